// Speculative 1-tap PAM4 DFE resolved by a Sklansky prefix tree over the word.
module nrx_dfe_la
  import nrx_pkg::*;
#(
    parameter nrx_cfg_t CFG        = NRX_CFG_LL,
    parameter type      y_word_t   = logic,
    parameter type      dec_word_t = logic
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  y_word_t          y_i,
    // Only the speculative thresholds of the table are used here.
    // verilator lint_off UNUSEDSIGNAL
    input  nrx_level_table_t table_i,
    // verilator lint_on UNUSEDSIGNAL
    input  nrx_dfe_ctrl_t    ctrl_i,
    output dec_word_t        dec_o
);

  localparam int unsigned Par = CFG.par;
  localparam int unsigned PrefixLevels = $clog2(Par);
  localparam int unsigned FirstStageLevels = (PrefixLevels < 4) ? PrefixLevels : 4;
  localparam int unsigned Hypotheses = NRX_LEVELS;
  localparam int unsigned Thresholds = NRX_LEVELS - 1;
  localparam int unsigned DiffW = NRX_THR_W + 2;  // y - ST and +-margin, exact

  typedef logic [NRX_SYM_W-1:0] symbol_t;
  typedef symbol_t [Hypotheses-1:0] symbol_map_t;  // entry h: symbol after previous symbol h
  typedef logic [Hypotheses-1:0] hyp_flag_t;

  // Apply earlier first, then later.
  function automatic symbol_map_t compose(symbol_map_t later, symbol_map_t earlier);
    symbol_map_t result;
    for (int h = 0; h < Hypotheses; h++) begin
      result[h] = later[earlier[h]];
    end
    return result;
  endfunction

  // Slot decision and flag under one hypothesis, {near, symbol}.
  function automatic logic [NRX_SYM_W:0] slice(logic [NRX_Y_W-1:0] y,
                                               logic [Thresholds-1:0][NRX_THR_W-1:0] threshold,
                                               logic [NRX_MARGIN_W-1:0] margin);
    logic signed [DiffW-1:0] diff;
    logic signed [DiffW-1:0] limit;
    symbol_t above;
    logic near;

    limit = DiffW'($signed({1'b0, margin}));
    above = '0;
    near  = 1'b0;
    for (int m = 0; m < Thresholds; m++) begin
      diff  = DiffW'($signed(y)) - DiffW'($signed(threshold[m]));
      above = above + NRX_SYM_W'(diff > 0);
      near  = near | ((diff < limit) && (diff > -limit));
    end
    return {near, above};
  endfunction

  // SPECULATIVE COMPARE
  symbol_map_t slot_map [Par];
  hyp_flag_t   slot_flag[Par];

  always_comb begin
    for (int k = 0; k < Par; k++) begin
      for (int h = 0; h < Hypotheses; h++) begin
        {slot_flag[k][h], slot_map[k][h]} =
            slice(y_i.sample[k], table_i.spec_threshold[h], ctrl_i.margin);
      end
    end
  end

  // PREFIX LEVELS 1-4
  // Sklansky: at level l every slot whose bit l-1 is set takes in the prefix
  // of the last slot below its half-group.
  symbol_map_t first_level[FirstStageLevels+1][Par]  /* verilator split_var */;

  for (genvar k = 0; k < Par; k++) begin : g_first_leaf
    assign first_level[0][k] = slot_map[k];
  end

  for (genvar l = 1; l <= FirstStageLevels; l++) begin : g_first_level
    for (genvar k = 0; k < Par; k++) begin : g_slot
      if (((k >> (l - 1)) & 1) != 0) begin : g_compose
        assign first_level[l][k] = compose(
            first_level[l-1][k], first_level[l-1][((k>>(l-1))<<(l-1))-1]
        );
      end else begin : g_pass
        assign first_level[l][k] = first_level[l-1][k];
      end
    end
  end

  // EDGE 6 REGISTERS
  symbol_map_t partial  [Par];
  symbol_map_t partial_q[Par];
  hyp_flag_t   flag_q   [Par];
  logic        valid_q;

  for (genvar k = 0; k < Par; k++) begin : g_partial
    assign partial[k] = first_level[FirstStageLevels][k];
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Par; k++) begin
      partial_q[k] <= partial[k];
      flag_q[k]    <= slot_flag[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= y_i.valid;
    end
  end

  // PREFIX LEVELS 5-7
  symbol_map_t second_level[FirstStageLevels:PrefixLevels][Par]  /* verilator split_var */;

  for (genvar k = 0; k < Par; k++) begin : g_second_leaf
    assign second_level[FirstStageLevels][k] = partial_q[k];
  end

  for (genvar l = FirstStageLevels + 1; l <= PrefixLevels; l++) begin : g_second_level
    for (genvar k = 0; k < Par; k++) begin : g_slot
      if (((k >> (l - 1)) & 1) != 0) begin : g_compose
        assign second_level[l][k] = compose(
            second_level[l-1][k], second_level[l-1][((k>>(l-1))<<(l-1))-1]
        );
      end else begin : g_pass
        assign second_level[l][k] = second_level[l-1][k];
      end
    end
  end

  symbol_map_t prefix[Par];

  for (genvar k = 0; k < Par; k++) begin : g_prefix
    assign prefix[k] = second_level[PrefixLevels][k];
  end

  // RESOLUTION
  // The seed loop is the last slot's map indexed by the seed, one 4-to-1
  // selection of two bits.
  symbol_t                          seed_q;
  logic    [Par-1:0][NRX_SYM_W-1:0] symbol;
  logic    [Par-1:0]                flag;

  always_comb begin
    for (int k = 0; k < Par; k++) begin
      symbol[k] = prefix[k][seed_q];
    end
    flag[0] = flag_q[0][seed_q];
    for (int k = 1; k < Par; k++) begin
      flag[k] = flag_q[k][symbol[k-1]];
    end
  end

  // EDGE 7 REGISTERS
  logic [Par-1:0][NRX_SYM_W-1:0] symbol_q;
  logic [Par-1:0]                out_flag_q;
  logic                          out_valid_q;

  always_ff @(posedge clk_i) begin
    symbol_q   <= symbol;
    out_flag_q <= flag;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      seed_q      <= '0;
    end else begin
      out_valid_q <= valid_q;
      if (valid_q) begin
        seed_q <= symbol[Par-1];
      end
    end
  end

  always_comb begin
    dec_o        = '0;
    dec_o.valid  = out_valid_q;
    dec_o.symbol = symbol_q;
    dec_o.flag   = out_flag_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q |=> out_valid_q)
  else $error("nrx_dfe_la: valid word lost between edge 6 and edge 7");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_q |=> !out_valid_q)
  else $error("nrx_dfe_la: invalid word came out valid");

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q |=> (seed_q == symbol_q[Par-1]))
  else $error("nrx_dfe_la: seed is not the last decision of the word");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_q |=> $stable(seed_q))
  else $error("nrx_dfe_la: seed moved on an invalid word");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(out_valid_q))
  else $error("nrx_dfe_la: unknown output valid");

  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_q |-> !$isunknown(symbol_q))
  else $error("nrx_dfe_la: unknown symbol on a valid word");
`endif

endmodule
