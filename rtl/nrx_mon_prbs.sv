// PRBS checker of the PCS bits with a programmable polynomial.
module nrx_mon_prbs
  import nrx_pkg::*;
#(
    parameter int unsigned PAR = 128
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       dp_rst_ni,
    input  logic                       valid_i,
    input  logic [          2*PAR-1:0] data_i,
    input  logic                       slip_i,
    input  logic                       enable_i,
    input  logic [     NRX_PRBS_W-1:0] poly_i,
    input  logic                       invert_i,
    input  logic [                7:0] lock_words_i,
    input  logic [                7:0] unlock_errors_i,
    output logic [$clog2(2*PAR+1)-1:0] bit_errors_o,
    output logic [  $clog2(PAR+1)-1:0] symbol_errors_o,
    output logic                       word_error_o,
    output logic                       locked_o,
    output logic                       lost_o,
    output logic                       building_o
);

  localparam int unsigned Bits = 2 * PAR;
  localparam int unsigned StateW = NRX_PRBS_W;
  localparam int unsigned BitCountW = $clog2(Bits + 1);
  localparam int unsigned SymCountW = $clog2(PAR + 1);
  localparam int unsigned GroupW = (Bits < 16) ? Bits : 16;
  localparam int unsigned Groups = Bits / GroupW;
  localparam int unsigned GroupCountW = $clog2(GroupW + 1);
  localparam int unsigned SymGroupW = (PAR < 16) ? PAR : 16;
  localparam int unsigned SymGroups = PAR / SymGroupW;
  localparam int unsigned SymGroupCountW = $clog2(SymGroupW + 1);
  localparam int unsigned BuildCountW = $clog2(Bits);

  typedef logic [StateW-1:0] mask_t;

  // REFERENCE MASKS
  // row_q[j] selects the state bits whose parity is bit j of the word, and
  // window_q[i] those of state bit i after the word. Both come from one run
  // of the recurrence over masks, one bit a cycle, started by a new polynomial.
  logic  [ NRX_PRBS_W-1:0] poly_q;
  logic                    building_q;
  logic  [BuildCountW-1:0] build_count_q;
  mask_t [     StateW-1:0] window_q;
  mask_t [       Bits-1:0] row_q;
  logic                    restart;
  mask_t                   new_row;

  assign restart = (poly_i != poly_q);

  always_comb begin
    new_row = '0;
    for (int e = 1; e <= StateW; e++) begin
      if (poly_q[e-1]) begin
        new_row = new_row ^ window_q[e-1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poly_q        <= '0;
      building_q    <= 1'b1;
      build_count_q <= '0;
      for (int i = 0; i < StateW; i++) begin
        window_q[i] <= mask_t'(1) << i;
      end
    end else if (restart) begin
      poly_q        <= poly_i;
      building_q    <= 1'b1;
      build_count_q <= '0;
      for (int i = 0; i < StateW; i++) begin
        window_q[i] <= mask_t'(1) << i;
      end
    end else if (building_q) begin
      build_count_q <= build_count_q + 1'b1;
      building_q    <= (build_count_q != BuildCountW'(Bits - 1));
      window_q[0]   <= new_row;
      for (int i = 1; i < StateW; i++) begin
        window_q[i] <= window_q[i-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (building_q && !restart) begin
      row_q[Bits-1] <= new_row;
      for (int j = 0; j < Bits - 1; j++) begin
        row_q[j] <= row_q[j+1];
      end
    end
  end

  // CHECK
  logic  [Bits-1:0] received;
  logic  [Bits-1:0] expected;
  logic  [Bits-1:0] error_bits;
  mask_t            state_q;
  mask_t            seeded;
  mask_t            free_run;
  logic             clean;
  logic             held;
  logic             check;

  always_comb begin
    for (int j = 0; j < Bits; j++) begin
      received[j] = data_i[j^1] ^ invert_i;
      expected[j] = ^(row_q[j] & state_q);
    end
    for (int i = 0; i < StateW; i++) begin
      free_run[i] = ^(window_q[i] & state_q);
      seeded[i]   = (i < Bits) ? received[Bits-1-i] : state_q[i-Bits];
    end
  end

  assign error_bits = received ^ expected;
  assign clean      = ~|error_bits;
  assign held       = !enable_i || building_q || restart;
  assign check      = valid_i && !held && !slip_i;

  // LOCK
  localparam logic [7:0] One = 8'd1;

  logic [7:0] run_q;
  logic       locked_q;
  logic       lost_q;
  logic       counted_q;
  logic       counted_d2_q;
  logic       loss;
  logic [7:0] run_next;
  logic       locked_step;
  logic       locked_next;
  logic [7:0] lock_target;

  assign lock_target = (lock_words_i == 8'd0) ? One : lock_words_i;

  // Step of the word at this edge, before the loss of lock of an earlier word
  always_comb begin
    run_next    = run_q;
    locked_step = locked_q;
    if (held) begin
      run_next    = '0;
      locked_step = 1'b0;
    end else if (valid_i) begin
      if (slip_i) begin
        run_next    = '0;
        locked_step = 1'b0;
      end else if (!locked_q) begin
        if (!clean) begin
          run_next = '0;
        end else if (run_q + One >= lock_target) begin
          run_next    = '0;
          locked_step = 1'b1;
        end else begin
          run_next = run_q + One;
        end
      end
    end
    locked_next = locked_step && !loss;
    if (loss) begin
      run_next = '0;
    end
  end

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      state_q   <= '0;
      run_q     <= '0;
      locked_q  <= 1'b0;
      lost_q    <= 1'b0;
      counted_q <= 1'b0;
    end else begin
      run_q     <= run_next;
      locked_q  <= locked_next;
      lost_q    <= locked_q && !locked_next;
      counted_q <= check && locked_q;
      if (valid_i) begin
        state_q <= (check && locked_q) ? free_run : seeded;
      end
    end
  end

  // ERROR COUNTS
  logic [Bits-1:0] error_q;
  logic [GroupCountW-1:0] bit_part_q[Groups];
  logic [SymGroupCountW-1:0] symbol_part_q[SymGroups];
  logic word_part_q;

  always_ff @(posedge clk_i) begin
    error_q <= error_bits;
  end

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < Groups; g++) begin
      bit_part_q[g] <= GroupCountW'($countones(error_q[g*GroupW+:GroupW]));
    end
    for (int g = 0; g < SymGroups; g++) begin
      logic [SymGroupW-1:0] symbol_bits;
      for (int m = 0; m < SymGroupW; m++) begin
        symbol_bits[m] = error_q[2*(g*SymGroupW+m)] | error_q[2*(g*SymGroupW+m)+1];
      end
      symbol_part_q[g] <= SymGroupCountW'($countones(symbol_bits));
    end
    word_part_q <= |error_q;
  end

  logic [BitCountW-1:0] bit_total;
  logic [SymCountW-1:0] symbol_total;
  logic [          7:0] unlock_target;

  always_comb begin
    bit_total = '0;
    for (int g = 0; g < Groups; g++) begin
      logic [BitCountW-1:0] part;
      part                  = '0;
      part[GroupCountW-1:0] = bit_part_q[g];
      bit_total             = bit_total + part;
    end
    symbol_total = '0;
    for (int g = 0; g < SymGroups; g++) begin
      logic [SymCountW-1:0] part;
      part                     = '0;
      part[SymGroupCountW-1:0] = symbol_part_q[g];
      symbol_total             = symbol_total + part;
    end
  end

  // The count and the field differ in width with P, so both are widened
  localparam int unsigned CompareW = (BitCountW > 8) ? BitCountW : 8;

  logic [CompareW-1:0] total_wide;
  logic [CompareW-1:0] target_wide;

  assign unlock_target = (unlock_errors_i == 8'd0) ? One : unlock_errors_i;

  always_comb begin
    total_wide                = '0;
    total_wide[BitCountW-1:0] = bit_total;
    target_wide               = '0;
    target_wide[7:0]          = unlock_target;
  end

  assign loss = counted_d2_q && (total_wide >= target_wide);

  logic [BitCountW-1:0] bit_errors_q;
  logic [SymCountW-1:0] symbol_errors_q;
  logic                 word_error_q;

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      counted_d2_q    <= 1'b0;
      bit_errors_q    <= '0;
      symbol_errors_q <= '0;
      word_error_q    <= 1'b0;
    end else begin
      counted_d2_q    <= counted_q;
      bit_errors_q    <= counted_d2_q ? bit_total : '0;
      symbol_errors_q <= counted_d2_q ? symbol_total : '0;
      word_error_q    <= counted_d2_q && word_part_q;
    end
  end

  assign bit_errors_o    = bit_errors_q;
  assign symbol_errors_o = symbol_errors_q;
  assign word_error_o    = word_error_q;
  assign locked_o        = locked_q;
  assign lost_o          = lost_q;
  assign building_o      = building_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Bits % GroupW == 0 && PAR % SymGroupW == 0)
    else $error("nrx_mon_prbs: the word does not split into count groups");
  end

  build_length_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(building_q) |-> building_q [* Bits])
  else $error("nrx_mon_prbs: mask build shorter than a word");

  no_lock_while_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !dp_rst_ni) held |=> !locked_q)
  else $error("nrx_mon_prbs: locked while disabled or building");

  counted_only_locked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !dp_rst_ni) counted_q |-> $past(locked_q))
  else $error("nrx_mon_prbs: errors counted of a word checked unlocked");

  errors_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !dp_rst_ni)
      bit_errors_q >= BitCountW'(symbol_errors_q) && symbol_errors_q <= SymCountW'(PAR) &&
      (word_error_q == (bit_errors_q != '0)))
  else $error("nrx_mon_prbs: bit, symbol and word counts disagree");
`endif

endmodule
