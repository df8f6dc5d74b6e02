// Register map types of the register block testbench.
package nrx_regs_tb_pkg;

  typedef enum int {
    NRX_ACC_RW,
    NRX_ACC_RO,
    NRX_ACC_W1C,
    NRX_ACC_W1P,
    NRX_ACC_RC
  } nrx_reg_access_e;

  // Adaptation groups, in the order of the owned masks
  typedef enum int {
    OWNER_OFFSET,
    OWNER_GAIN,
    OWNER_FFE,
    OWNER_LEVELS,
    OWNER_TARGET
  } nrx_owner_e;

  typedef struct {
    string                   name;
    logic [11:0]             addr;
    nrx_reg_access_e access;
    bit                      mapped;
    bit                      dp;
    bit                      strobe;
    logic [31:0]             mask;
    logic [31:0]             reset;
    logic [31:0]             owned[5];
  } nrx_reg_entry_t;

  `include "nrx_regs_map.svh"

  function automatic logic [31:0] lane_mask(logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

endpackage
