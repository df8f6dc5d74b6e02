// Checks that every FFE word equals a direct convolution with one bank.
module nrx_ffe_no_mix_check
  import nrx_pkg::*;
  import nrx_preset_pkg::*;
#(
    parameter nrx_cfg_t CFG = NRX_CFG_LL_P8
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     dp_rst_ni,
    input logic                                     x_valid_i,
    input logic          [CFG.par-1:0][NRX_X_W-1:0] x_sample_i,
    input nrx_bank_req_t                            bank_apb_i,
    input nrx_bank_req_t                            bank_adapt_i,
    input logic                                     adapt_owns_i,
    input nrx_preset_cmd_t                          preset_i,
    input logic                                     y_valid_i,
    input logic          [CFG.par-1:0][NRX_Y_W-1:0] y_sample_i,
    input nrx_ffe_stat_t                            stat_i
);

  localparam int unsigned Par = CFG.par;
  localparam int unsigned Taps = CFG.taps;
  localparam int unsigned Pre = CFG.pre_taps;
  localparam int unsigned Post = nrx_post_taps(CFG);
  localparam int unsigned SumW = 32;

  typedef logic [Taps-1:0][NRX_COEF_W-1:0] bank_t;
  typedef logic [Par-1:0][NRX_X_W-1:0] word_t;
  typedef logic [Post-1:0][NRX_X_W-1:0] tail_t;
  typedef logic [Pre-1:0][NRX_X_W-1:0] head_t;
  typedef logic [Par-1:0][NRX_Y_W-1:0] out_t;

  // REFERENCE BANKS
  // Kept from the requests alone, by the rules of the unit notes.
  // APB writes go by the ownership one edge old, adaptation writes need it
  // before both edges, and a preset load sets both banks over them with the
  // main cursor of its command.
  function automatic bank_t preset_of(int unsigned preset);
    bank_t bank;
    for (int unsigned t = 0; t < Taps; t++) begin
      bank[t] = nrx_preset_tap(CFG, preset, t);
    end
    return bank;
  endfunction

  bank_t ref_shadow_q;
  bank_t ref_active_q;
  bank_t ref_shadow_d;
  bank_t ref_active_d;
  logic  ref_owned_q;

  always_comb begin
    ref_shadow_d = ref_shadow_q;
    ref_active_d = ref_active_q;
    for (int t = 0; t < Taps; t++) begin
      if (!ref_owned_q && bank_apb_i.write && int'(bank_apb_i.tap) == t) begin
        ref_shadow_d[t] = bank_apb_i.value;
      end
      if (adapt_owns_i && ref_owned_q && bank_adapt_i.write && int'(bank_adapt_i.tap) == t) begin
        ref_shadow_d[t] = bank_adapt_i.value;
      end
    end
    if (bank_apb_i.swap || bank_adapt_i.swap) begin
      ref_active_d = ref_shadow_d;
    end
    if (preset_i.load) begin
      ref_shadow_d = preset_of(int'(preset_i.index));
      ref_shadow_d[Pre] = preset_i.main;
      ref_active_d = ref_shadow_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_shadow_q <= preset_of(0);
      ref_active_q <= preset_of(0);
      ref_owned_q  <= 1'b0;
    end else begin
      ref_shadow_q <= ref_shadow_d;
      ref_active_q <= ref_active_d;
      ref_owned_q  <= adapt_owns_i;
    end
  end

  // WORDS
  // cur_q is the word after its edge 3. Only a valid word is checked, so cur_q
  // is kept as it came. Of its neighbours only the samples within reach of the
  // taps are kept. The previous word's are zeros when it is not valid. The
  // next word's are taken as they come, and the taps that reach them count
  // for zero when it is not valid, in the form the design uses, so that the
  // solver sees each product as one term.
  word_t cur_q;
  tail_t prev_q;
  logic  cur_valid_q;
  head_t next_word;
  logic  next_valid;

  assign next_word  = x_sample_i[Pre-1:0];
  assign next_valid = x_valid_i;

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      cur_valid_q <= 1'b0;
    end else begin
      cur_valid_q <= x_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    cur_q  <= x_sample_i;
    prev_q <= cur_valid_q ? cur_q[Par-Post+:Post] : '0;
  end

  // DIRECT CONVOLUTION
  function automatic logic signed [NRX_X_W-1:0] stream(tail_t prev, word_t cur, head_t next,
                                                       int index);
    if (index < 0) begin
      return prev[Post+index];
    end else if (index >= Par) begin
      return next[index-Par];
    end
    return cur[index];
  endfunction

  function automatic out_t convolve(tail_t prev, word_t cur, head_t next, logic next_valid,
                                    bank_t bank);
    out_t result;
    for (int k = 0; k < Par; k++) begin
      logic signed [SumW-1:0] acc;
      logic signed [SumW-1:0] shifted;
      acc = 0;
      for (int t = 0; t < Taps; t++) begin
        logic signed [NRX_COEF_W+NRX_X_W-1:0] product;
        logic signed [        NRX_COEF_W-1:0] coef;
        coef = (k + int'(Pre) - t >= int'(Par) && !next_valid) ? '0 : bank[t];
        product = coef * stream(prev, cur, next, k + Pre - t);
        acc = acc + SumW'(product);
      end
      shifted = (acc + 128) >>> 8;
      if (shifted > 127) begin
        result[k] = 8'sd127;
      end else if (shifted < -128) begin
        result[k] = -8'sd128;
      end else begin
        result[k] = NRX_Y_W'(shifted);
      end
    end
    return result;
  endfunction

  // EXPECTED WORD, TWO EDGES ON
  // The word takes the whole active bank as it stands between its edges 3 and
  // 4. That bank is checked against the reference banks on every edge.
  bank_t word_bank;

  always_comb begin
    for (int t = 0; t < Taps; t++) begin
      word_bank[t] = stat_i.active[t];
    end
  end

  out_t expected_d;
  out_t expected_q;
  out_t expected_qq;
  logic expected_valid_q;
  logic expected_valid_qq;

  assign expected_d = convolve(prev_q, cur_q, next_word, next_valid, word_bank);

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      expected_valid_q  <= 1'b0;
      expected_valid_qq <= 1'b0;
    end else begin
      expected_valid_q  <= cur_valid_q;
      expected_valid_qq <= expected_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    expected_q  <= expected_d;
    expected_qq <= expected_q;
  end

  // PROPERTIES
  logic active_matches;
  logic shadow_matches;
  logic word_matches;

  always_comb begin
    active_matches = 1'b1;
    shadow_matches = 1'b1;
    for (int t = 0; t < Taps; t++) begin
      active_matches = active_matches && (stat_i.active[t] == ref_active_q[t]);
      shadow_matches = shadow_matches && (stat_i.shadow[t] == ref_shadow_q[t]);
    end
  end

  assign word_matches = (y_valid_i == expected_valid_qq) &&
      (!expected_valid_qq || y_sample_i == expected_qq);

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (active_matches);
      assert (shadow_matches);
    end
    if (rst_ni && dp_rst_ni) begin
      assert (word_matches);
    end
  end
`else
  no_mix_active_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_matches)
  else $error("ffe no-mix check: active bank differs from the reference");

  no_mix_shadow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shadow_matches)
  else $error("ffe no-mix check: shadow bank differs from the reference");

  no_mix_word_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !dp_rst_ni)
      expected_valid_qq |-> y_valid_i && y_sample_i == expected_qq)
  else $error("ffe no-mix check: a word is not the convolution with its one bank");

  no_mix_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !dp_rst_ni)
      !expected_valid_qq |-> !y_valid_i)
  else $error("ffe no-mix check: output valid without a valid word");
`endif

endmodule
