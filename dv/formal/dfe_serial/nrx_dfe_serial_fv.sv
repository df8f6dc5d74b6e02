// Proof harness: the look-ahead DFE against a serial DFE on every input.
`include "nrx_typedef.svh"

module nrx_dfe_serial_fv
  import nrx_pkg::*;
#(
    parameter int unsigned PAR = 8
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     y_valid_i,
    input logic             [         PAR-1:0][7:0] y_i,
    input nrx_level_table_t                         table_i,
    input logic             [NRX_MARGIN_W-1:0]      margin_i
);

  localparam nrx_cfg_t CFG = (PAR == 4) ? NRX_CFG_LL_P4 : NRX_CFG_LL_P8;

  `NRX_TYPEDEF_ALL(CFG)

  // At P of 16 or less the whole prefix tree sits in front of edge 6, which
  // the edge 6 invariants below rely on.
  if ($clog2(PAR) > 4) begin : g_par_check
    $error("nrx_dfe_serial_fv: the edge 6 invariants need P of 16 or less");
  end

  // START IN RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // DESIGN
  nrx_eq_word_t  y_word;
  nrx_dfe_ctrl_t ctrl;
  nrx_dec_word_t dec;

  assign y_word.valid  = y_valid_i;
  assign y_word.sample = y_i;
  assign ctrl.margin   = margin_i;

  nrx_dfe_la #(
      .CFG       (CFG),
      .y_word_t  (nrx_eq_word_t),
      .dec_word_t(nrx_dec_word_t)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .y_i    (y_word),
      .table_i(table_i),
      .ctrl_i (ctrl),
      .dec_o  (dec)
  );

  // SERIAL REFERENCE
  // The word is run through a serial DFE once for every seed, on the edge at
  // which the design takes it. The seed is known one edge later and picks
  // one of the four results, which is the serial DFE of the word.
  logic [3:0][PAR-1:0][1:0] hypothesis_symbol;
  logic [3:0][PAR-1:0]      hypothesis_flag;

  for (genvar h = 0; h < 4; h++) begin : g_hypothesis
    nrx_dfe_serial_ref #(
        .PAR(PAR)
    ) u_ref (
        .seed_i          (2'(h)),
        .y_i             (y_i),
        .spec_threshold_i(table_i.spec_threshold),
        .margin_i        (margin_i),
        .symbol_o        (hypothesis_symbol[h]),
        .flag_o          (hypothesis_flag[h])
    );
  end

  logic [    3:0][PAR-1:0][1:0] hypothesis_symbol_q;
  logic [    3:0][PAR-1:0]      hypothesis_flag_q;
  logic [PAR-1:0][    3:0]      near_q;
  logic                         valid_q;
  logic [    1:0]               seed_q;
  logic [PAR-1:0][    1:0]      symbol;
  logic [PAR-1:0]               flag;
  logic [PAR-1:0][    1:0]      symbol_q;
  logic [PAR-1:0]               flag_q;
  logic                         out_valid_q;

  assign symbol = hypothesis_symbol_q[seed_q];
  assign flag   = hypothesis_flag_q[seed_q];

  always_ff @(posedge clk_i) begin
    hypothesis_symbol_q <= hypothesis_symbol;
    hypothesis_flag_q   <= hypothesis_flag;
    near_q              <= g_hypothesis[0].u_ref.near;
    symbol_q            <= symbol;
    flag_q              <= flag;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= 1'b0;
      out_valid_q <= 1'b0;
      seed_q      <= '0;
    end else begin
      valid_q     <= y_valid_i;
      out_valid_q <= valid_q;
      if (valid_q) begin
        seed_q <= symbol[PAR-1];
      end
    end
  end

  // SLOT LEMMA
  // Every slot and hypothesis of the speculative compare equals the serial
  // slicer on the same inputs. The lemma tasks prove it for every input and
  // the main tasks assume it, so that the solver of the main tasks shares the
  // comparator terms and only has to match the prefix tree to the chain.
  logic slot_lemma;

  always_comb begin
    slot_lemma = 1'b1;
    for (int k = 0; k < PAR; k++) begin
      for (int h = 0; h < 4; h++) begin
        slot_lemma = slot_lemma && (u_dut.slot_map[k][h] == g_hypothesis[0].u_ref.level[k][h]) &&
            (u_dut.slot_flag[k][h] == g_hypothesis[0].u_ref.near[k][h]);
      end
    end
  end

`ifdef NRX_DFE_SLOT_LEMMA
  always_comb begin
    assert (slot_lemma);
  end
`else
  always_comb begin
    assume (slot_lemma);
  end

  // EDGE 6 INVARIANTS
  // Entry h of partial_q[k] is slot k of the serial DFE seeded with h. These
  // make the equality below inductive at depth 1.
  always_comb begin
    if (started_q && rst_ni) begin
      assert (u_dut.valid_q == valid_q);
      for (int k = 0; k < PAR; k++) begin
        for (int h = 0; h < 4; h++) begin
          assert (u_dut.partial_q[k][h] == hypothesis_symbol_q[h][k]);
          assert (u_dut.flag_q[k][h] == near_q[k][h]);
        end
      end
    end
  end

  // EQUALITY
  always_comb begin
    if (started_q && rst_ni) begin
      assert (dec.valid == out_valid_q);
      assert (u_dut.seed_q == seed_q);
      if (out_valid_q) begin
        assert (dec.symbol == symbol_q);
        assert (dec.flag == flag_q);
      end
    end
  end
`endif

endmodule
