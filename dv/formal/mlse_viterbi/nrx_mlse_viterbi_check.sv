// Checks every MLSE sub-block decision against a serial Viterbi over its window.
module nrx_mlse_viterbi_check
  import nrx_pkg::*;
#(
    parameter nrx_cfg_t    CFG     = NRX_CFG_LR_P8,
    parameter int unsigned BranchW = NRX_BM_W
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input logic                                             y_valid_i,
    input logic [CFG.par-1:0][  NRX_Y_W-1:0]                y_sample_i,
    input logic [        3:0][          3:0][NRX_THR_W-1:0] reference_i,
    input logic                                             dec_valid_i,
    input logic [CFG.par-1:0][NRX_SYM_W-1:0]                dec_symbol_i
);

  localparam int unsigned Par = CFG.par;
  localparam int unsigned SubBlock = CFG.sub_block;
  localparam int unsigned Segments = Par / SubBlock;
  localparam int unsigned Depth = 11;  // dec_o after edge 15 sees its word in entry 9
  localparam int unsigned BranchMax = (1 << BranchW) - 1;

  typedef logic [3:0][3:0][BranchW-1:0] branch_t;

  // BRANCH METRICS
  // The metrics are formed as the word enters, so a proof can hold them
  // against the design's own branch register.
  function automatic branch_t branches(logic [NRX_Y_W-1:0] sample, logic valid,
                                       logic [3:0][3:0][NRX_THR_W-1:0] reference);
    branch_t result;
    int      distance;
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        distance = (valid ? int'($signed(sample)) : 0) - int'($signed(reference[i][j]));
        if (distance < 0) distance = -distance;
        result[i][j] = (distance > int'(BranchMax)) ? BranchW'(BranchMax) : BranchW'(distance);
      end
    end
    return result;
  endfunction

  branch_t [Par-1:0] branch_now;

  always_comb begin
    for (int k = 0; k < Par; k++) begin
      branch_now[k] = branches(y_sample_i[k], y_valid_i, reference_i);
    end
  end

  // WORD HISTORY
  // Entry d holds the metrics of the word that met the branch-metric edge
  // d+1 edges before the current one.
  branch_t [Depth-1:0][Par-1:0] branch_q;

  always_ff @(posedge clk_i) begin
    branch_q <= {branch_q[Depth-2:0], branch_now};
  end

  // The window stream: previous word, own word, next word.
  branch_t [3*Par-1:0] stream;

  assign stream = {branch_q[8], branch_q[9], branch_q[10]};

  logic [Par-1:0][NRX_SYM_W-1:0] expected;

  for (genvar b = 0; b < Segments; b++) begin : g_block
    nrx_mlse_viterbi_ref #(
        .SubBlock(SubBlock),
        .BranchW (BranchW)
    ) u_ref (
        .metric_i  (stream[Par+b*SubBlock-SubBlock+:3*SubBlock]),
        .symbol_o  (expected[b*SubBlock+:SubBlock]),
        .metric_o  (),
        .path_o    (),
        .best_o    (),
        .survivor_o()
    );
  end

  // ASSERTIONS
  // Yosys takes one clocked expression, so the property has no implication.
  viterbi_equal_a :
  assert property (@(posedge clk_i) !rst_ni || !dec_valid_i || (dec_symbol_i == expected));

endmodule
