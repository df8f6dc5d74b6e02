`verilator_config
// Coverage counts the design and the cover points. The testbenches, reference
// models and checkers carry no points, which also keeps the long initial
// process of a unit testbench small enough to compile in reasonable time.
coverage_off -file "*/dv/units/*"
coverage_off -file "*/dv/tb/*"
coverage_off -file "*/dv/common/*"
coverage_off -file "*/dv/formal/*"
