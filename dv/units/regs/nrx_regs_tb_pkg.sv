// Register map types of the register block testbench.
package nrx_regs_tb_pkg;

  // Adaptation groups, in the order of the owned masks
  typedef enum int {
    OWNER_OFFSET,
    OWNER_GAIN,
    OWNER_FFE,
    OWNER_LEVELS,
    OWNER_TARGET
  } nrx_owner_e;

  `include "nrx_reg_entry.svh"
  `include "nrx_regs_map.svh"

  function automatic logic [31:0] lane_mask(logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

endpackage
