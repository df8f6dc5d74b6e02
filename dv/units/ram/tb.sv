// Unit testbench of the RAM wrapper, in the macro and in flops, against an array model.
`timescale 1ns / 1ps

module tb;

  localparam int WatchdogCycles = 100000;

  logic clk;
  int   errors;
  int   checks;
  int   forwards;
  int   row_collisions;
  int   cycles;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // One wrapper with its own model and stimulus. A read at edge E must
  // return the word after every write up to and including E.
  `define RAM_BENCH(NAME, WIDTH_VALUE, DEPTH_VALUE) \
    localparam int NAME``_w = WIDTH_VALUE; \
    localparam int NAME``_d = DEPTH_VALUE; \
    logic                         NAME``_write; \
    logic [$clog2(NAME``_d)-1:0]  NAME``_write_addr; \
    logic [NAME``_w-1:0]          NAME``_write_data; \
    logic                         NAME``_read; \
    logic [$clog2(NAME``_d)-1:0]  NAME``_read_addr; \
    logic [NAME``_w-1:0]          NAME``_read_data; \
    logic [NAME``_w-1:0]          NAME``_model[NAME``_d]; \
    bit                           NAME``_known[NAME``_d]; \
    logic [NAME``_w-1:0]          NAME``_expected; \
    bit                           NAME``_pending; \
    nrx_ram_1r1w #( \
        .WIDTH(NAME``_w), \
        .DEPTH(NAME``_d) \
    ) u_``NAME ( \
        .clk_i       (clk), \
        .write_i     (NAME``_write), \
        .write_addr_i(NAME``_write_addr), \
        .write_data_i(NAME``_write_data), \
        .read_i      (NAME``_read), \
        .read_addr_i (NAME``_read_addr), \
        .read_data_o (NAME``_read_data) \
    ); \
    always @(posedge clk) begin \
      if (NAME``_write) begin \
        NAME``_model[NAME``_write_addr] = NAME``_write_data; \
        NAME``_known[NAME``_write_addr] = 1; \
      end \
      NAME``_pending = NAME``_read && NAME``_known[NAME``_read_addr]; \
      if (NAME``_read) NAME``_expected = NAME``_model[NAME``_read_addr]; \
      if (NAME``_read && NAME``_write && NAME``_read_addr == NAME``_write_addr) forwards++; \
    end \
    always @(negedge clk) begin \
      if (NAME``_pending) begin \
        checks++; \
        if (NAME``_read_data !== NAME``_expected) begin \
          errors++; \
          if (errors < 20) $error(`"NAME: read %h, expected %h`", NAME``_read_data, \
                                  NAME``_expected); \
        end \
      end \
    end

  `RAM_BENCH(macro, 24, 256)
  `RAM_BENCH(flops, 8, 16)

  // Lanes of one macro word share a row, so a write to one lane and a read of
  // the other on one edge must leave the read untouched.
  always @(posedge clk) begin
    if (macro_write && macro_read && (macro_write_addr >> 1) == (macro_read_addr >> 1) &&
        macro_write_addr != macro_read_addr) begin
      row_collisions++;
    end
  end

  // STIMULUS
  // Addresses come from a small window, so reads often meet the write of the
  // same edge, and full sweeps fill every word first.
  task automatic drive(int mode, int step);
    macro_write      = ($urandom_range(0, 3) != 0);
    macro_read       = ($urandom_range(0, 3) != 0);
    macro_write_data = 24'($urandom);
    flops_write      = ($urandom_range(0, 3) != 0);
    flops_read       = ($urandom_range(0, 3) != 0);
    flops_write_data = 8'($urandom);
    case (mode)
      0: begin
        macro_write      = 1'b1;
        macro_write_addr = 8'(step);
        macro_read       = 1'b0;
        flops_write      = 1'b1;
        flops_write_addr = 4'(step);
        flops_read       = 1'b0;
      end
      1: begin
        macro_write_addr = 8'($urandom_range(0, 3)) + 8'(step % 64) * 4;
        macro_read_addr  = (($urandom_range(0, 1) == 0) ? macro_write_addr :
            macro_write_addr ^ 8'($urandom_range(1, 3)));
        flops_write_addr = 4'($urandom);
        flops_read_addr  = ($urandom_range(0, 1) == 0) ? flops_write_addr : 4'($urandom);
      end
      default: begin
        macro_write_addr = 8'($urandom);
        macro_read_addr  = 8'($urandom);
        flops_write_addr = 4'($urandom);
        flops_read_addr  = 4'($urandom);
      end
    endcase
  endtask

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  initial begin
    cycles         = 0;
    errors         = 0;
    checks         = 0;
    forwards       = 0;
    row_collisions = 0;
    macro_write    = 1'b0;
    macro_read     = 1'b0;
    flops_write    = 1'b0;
    flops_read     = 1'b0;
    for (int step = 0; step < 256; step++) begin
      @(negedge clk);
      drive(0, step);
    end
    for (int step = 0; step < 20000; step++) begin
      @(negedge clk);
      drive((step % 3 == 0) ? 2 : 1, step);
    end
    @(negedge clk);
    macro_write = 1'b0;
    macro_read  = 1'b0;
    flops_write = 1'b0;
    flops_read  = 1'b0;
    repeat (2) @(negedge clk);

    $display("%0d reads checked, %0d forwarded, %0d reads beside a write in the same macro row",
             checks, forwards, row_collisions);
    if (checks < 10000 || forwards < 1000 || row_collisions < 500) begin
      errors++;
      $error("too few reads, forwards or row collisions");
    end
    if (errors != 0) begin
      $error("FAIL: %0d errors", errors);
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
