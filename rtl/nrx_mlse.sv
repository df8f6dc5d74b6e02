// Sliding-block 4-state Viterbi detector for the 1+aD target with path-metric reliability flags.
module nrx_mlse
  import nrx_pkg::*;
#(
    parameter nrx_cfg_t CFG        = NRX_CFG_LR,
    parameter type      y_word_t   = logic,
    parameter type      dec_word_t = logic
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  y_word_t          y_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the reference table is used
    input  nrx_level_table_t table_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  nrx_mlse_ctrl_t   ctrl_i,
    output dec_word_t        dec_o
);

  localparam int unsigned Par = CFG.par;
  localparam int unsigned SubBlock = CFG.sub_block;
  localparam int unsigned Segments = Par / SubBlock;
  localparam int unsigned States = NRX_LEVELS;
  localparam int unsigned BranchMax = (1 << NRX_BM_W) - 1;
  localparam int unsigned MetricW = $clog2(BranchMax * SubBlock + 1);  // segment matrix entries
  localparam int unsigned DiffW = NRX_THR_W + 1;
  localparam int unsigned ValidStages = 10;  // edges 6 to 15

  typedef logic [States-1:0][States-1:0][NRX_BM_W-1:0] branch_t;
  typedef logic [States-1:0][States-1:0][MetricW-1:0] matrix_t;
  typedef logic [SubBlock-1:0][States-1:0][States-1:0][MetricW-1:0] matrices_t;
  typedef logic [SubBlock-2:0][States-1:0][States-1:0][NRX_SYM_W-1:0] args_t;

  if (SubBlock < 2 || SubBlock > 16 || Par % SubBlock != 0 ||
      (SubBlock & (SubBlock - 1)) != 0) begin : g_cfg_check
    $error("nrx_mlse: sub-block must be a power of two from 2 to 16 that divides P");
  end

  // BRANCH METRICS
  function automatic logic [NRX_BM_W-1:0] branch_metric(logic signed [NRX_Y_W-1:0] value,
                                                        logic signed [NRX_THR_W-1:0] reference);
    logic signed [DiffW-1:0] diff;
    logic [DiffW-1:0] magnitude;
    diff      = DiffW'(value) - DiffW'(reference);
    magnitude = diff[DiffW-1] ? -diff : diff;
    return (magnitude > DiffW'(BranchMax)) ? NRX_BM_W'(BranchMax) : magnitude[NRX_BM_W-1:0];
  endfunction

  // Words that are not valid enter as zero samples, which closes the windows
  // next to them.
  logic [Par-1:0][NRX_Y_W-1:0] sample;
  branch_t [Par-1:0] branch_d;
  branch_t [Par-1:0] branch_q;

  assign sample = y_i.valid ? y_i.sample : '0;

  always_comb begin
    for (int k = 0; k < Par; k++) begin
      for (int i = 0; i < States; i++) begin
        for (int j = 0; j < States; j++) begin
          branch_d[k][i][j] = branch_metric(sample[k], table_i.reference[i][j]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    branch_q <= branch_d;
  end

  // VALID PIPELINE
  // valid_q[e-6] is the valid bit of the word after edge e.
  logic [ValidStages-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[ValidStages-2:0], y_i.valid};
    end
  end

  // SEGMENT TREES, EDGES 7 TO 10
  matrices_t [Segments-1:0] prefix_10;
  matrices_t [Segments-1:0] suffix_10;
  args_t     [Segments-1:0] arg_10;

  for (genvar s = 0; s < Segments; s++) begin : g_segment
    nrx_mlse_segment #(
        .SubBlock(SubBlock),
        .MetricW (MetricW)
    ) u_segment (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (valid_q[4]),
        .leaf_i  (branch_q[s*SubBlock+:SubBlock]),
        .prefix_o(prefix_10[s]),
        .suffix_o(suffix_10[s]),
        .arg_o   (arg_10[s])
    );
  end

  // EDGE 11: WAIT FOR THE NEXT WORD
  matrices_t [Segments-1:0] prefix_11;
  matrices_t [Segments-1:0] suffix_11;
  args_t     [Segments-1:0] arg_11;
  matrix_t                  previous_root;  // last root of the word before the one after edge 11

  always_ff @(posedge clk_i) begin
    prefix_11     <= prefix_10;
    suffix_11     <= suffix_10;
    arg_11        <= arg_10;
    previous_root <= prefix_11[Segments-1][SubBlock-1];
  end

  // SUB-BLOCK WINDOWS, EDGES 12 TO 15
  logic [Par-1:0][NRX_SYM_W-1:0] symbol;
  logic [Par-1:0]                flag;

  for (genvar b = 0; b < Segments; b++) begin : g_window
    matrix_t warm_root;
    matrix_t next_root;

    if (b == 0) begin : g_first
      assign warm_root = previous_root;
    end else begin : g_inner_warm
      assign warm_root = prefix_11[b-1][SubBlock-1];
    end

    if (b == Segments - 1) begin : g_last
      assign next_root = prefix_10[0][SubBlock-1];
    end else begin : g_inner_next
      assign next_root = prefix_11[b+1][SubBlock-1];
    end

    nrx_mlse_window #(
        .SubBlock(SubBlock),
        .MetricW (MetricW)
    ) u_window (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .valid_i    (valid_q[5]),
        .warm_root_i(warm_root),
        .prefix_i   (prefix_11[b]),
        .suffix_i   (suffix_11[b]),
        .arg_i      (arg_11[b]),
        .next_root_i(next_root),
        .threshold_i(ctrl_i.margin),
        .symbol_o   (symbol[b*SubBlock+:SubBlock]),
        .flag_o     (flag[b*SubBlock+:SubBlock])
    );
  end

  // OUTPUT
  dec_word_t dec;

  always_comb begin
    dec        = '0;
    dec.valid  = valid_q[ValidStages-1];
    dec.symbol = symbol;
    dec.flag   = flag;
  end

  assign dec_o = dec;

  // ASSERTIONS
  valid_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dec_o.valid || $past(
      y_i.valid, ValidStages
  ));

endmodule
