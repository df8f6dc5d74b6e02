// Proof harness: the MLSE with free samples, references and valid bits against the serial Viterbi.
`include "nrx_typedef.svh"

module nrx_mlse_viterbi_top
  import nrx_pkg::*;
#(
    parameter int unsigned Par      = 4,
    parameter int unsigned SubBlock = 2
) (
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input logic                                                y_valid_i,
    input logic [         Par-1:0][NRX_Y_W-1:0]                y_sample_i,
    input logic [             3:0][        3:0][NRX_THR_W-1:0] reference_i,
    input logic [NRX_MARGIN_W-1:0]                             margin_i
);

  localparam nrx_cfg_t CFG = '{
      build: NRX_BUILD_LR,
      par: Par,
      sub_adcs: 2,
      adc_w: NRX_ADC_W,
      y_w: NRX_Y_W,
      coef_w: NRX_COEF_W,
      taps: 4,
      pre_taps: 1,
      sub_block: SubBlock,
      afe_delay: 0
  };

  `NRX_TYPEDEF_ALL(CFG)

  nrx_eq_word_t     y_word;
  nrx_level_table_t level_table;
  nrx_mlse_ctrl_t   ctrl;
  nrx_dec_word_t    dec_word;

  always_comb begin
    y_word                = '0;
    y_word.valid          = y_valid_i;
    y_word.sample         = y_sample_i;
    level_table           = '0;
    level_table.reference = reference_i;
    ctrl                  = '0;
    ctrl.margin           = margin_i;
  end

  nrx_mlse #(
      .CFG       (CFG),
      .y_word_t  (nrx_eq_word_t),
      .dec_word_t(nrx_dec_word_t)
  ) u_mlse (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .y_i    (y_word),
      .table_i(level_table),
      .ctrl_i (ctrl),
      .dec_o  (dec_word)
  );

  nrx_mlse_viterbi_check #(
      .CFG(CFG)
  ) u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .y_valid_i   (y_valid_i),
      .y_sample_i  (y_sample_i),
      .reference_i (reference_i),
      .dec_valid_i (dec_word.valid),
      .dec_symbol_i(dec_word.symbol)
  );

`ifdef NRX_MLSE_ANY_STATE
  // ANY START STATE
  // Every register, the check's history included, starts in any state and
  // the reset is free. A decision after Age edges reads only registers loaded
  // from the inputs of those edges, so checking it there covers every
  // reachable state from edge Age on. The reset-start tasks cover the edges
  // before it.
  localparam int unsigned Age = 12;

  logic [3:0] age_q = '0;

  always_ff @(posedge clk_i) begin
    if (age_q != 4'd15) begin
      age_q <= age_q + 4'd1;
    end
  end

  always_comb begin
    if (age_q >= 4'(Age)) begin
      assert (!rst_ni || !dec_word.valid || dec_word.symbol == u_check.expected);
    end
  end
`else
  // START IN RESET
  // The stage registers have no reset, so the first two edges run in reset
  // and every register that a checked window reads was loaded from the inputs.
  logic [1:0] steps = '0;

  always_ff @(posedge clk_i) begin
    if (steps != 2'd3) begin
      steps <= steps + 2'd1;
    end
  end

  always_comb begin
    if (steps < 2'd2) begin
      assume (!rst_ni);
    end
  end

`ifdef NRX_MLSE_REACH
  // A valid decision with a symbol other than 0 leaves within the depth of
  // the base task, with both lemmas assumed.
  always_comb begin
    if (steps == 2'd3) begin
      cover (rst_ni && dec_word.valid && dec_word.symbol != '0);
    end
  end
`else
`ifndef NRX_MLSE_BRANCH_LEMMA
  // The check's history starts at the design's branch register.
  always_comb begin
    if (steps != 2'd0) begin
      assert (u_mlse.branch_q == u_check.branch_q[0]);
    end
  end
`endif
`endif
`endif

  // TREE LEMMA
  // The tree form of every window gives the serial Viterbi's decisions. The
  // lemma tasks prove it for free metrics, so the decision tasks assume it and
  // only have to match the pipeline to the tree form.
  localparam int unsigned Segments = Par / SubBlock;

  for (genvar b = 0; b < Segments; b++) begin : g_window
    logic [SubBlock-1:0][1:0] tree_symbol;

    nrx_mlse_viterbi_tree #(
        .SubBlock(SubBlock),
        .BranchW (NRX_BM_W),
        .WindowW (NRX_METRIC_W)
    ) u_tree (
        .metric_i    (u_check.stream[Par+b*SubBlock-SubBlock+:3*SubBlock]),
        .alpha_o     (),
        .warm_root_o (),
        .trace_root_o(),
        .warm_arg_o  (),
        .trace_arg_o (),
        .beta_o      (),
        .root_o      (),
        .arg_o       (),
        .node_o      (),
        .pair_o      (),
        .pair_index_o(),
        .best_o      (),
        .symbol_o    (tree_symbol)
    );

`ifndef NRX_MLSE_BRANCH_LEMMA
    always_comb begin
      assume (tree_symbol == u_check.expected[b*SubBlock+:SubBlock]);
    end
`endif
  end

  // BRANCH LEMMA
  // The design's branch metrics equal the check's for every input. The lemma
  // tasks prove it, and the decision tasks assume it, so their solver shares
  // the metric terms and only has to match the trees to the serial Viterbi.
  logic branch_lemma;

  assign branch_lemma = (u_mlse.branch_d == u_check.branch_now);

`ifdef NRX_MLSE_BRANCH_LEMMA
  always_comb begin
    assert (branch_lemma);
  end
`else
  always_comb begin
    assume (branch_lemma);
  end
`endif

endmodule
