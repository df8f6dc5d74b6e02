// Register map entry of the testbenches, filled by the generated map builder.
// Included inside each testbench package, so it carries no include guard.
typedef enum int {
  NRX_ACC_RW,
  NRX_ACC_RO,
  NRX_ACC_W1C,
  NRX_ACC_W1P,
  NRX_ACC_RC
} nrx_reg_access_e;

typedef struct {
  string           name;
  logic [11:0]     addr;
  nrx_reg_access_e access;
  bit              mapped;
  bit              dp;
  bit              strobe;
  logic [31:0]     mask;
  logic [31:0]     reset;
  logic [31:0]     owned[5];
} nrx_reg_entry_t;
