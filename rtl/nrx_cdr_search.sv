// Clock-recovery frequency search: a survey of the grid, then a lock on its best point.
module nrx_cdr_search
  import nrx_pkg::*;
#(
    parameter int unsigned Par     = 128,
    parameter int unsigned FreqW   = 19,
    parameter int signed   FreqMax = 161061,
    parameter int unsigned FailW   = 24,
    parameter int unsigned CountW  = $clog2(Par + 1)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       dp_rst_ni,
    input  nrx_cdr_ctrl_t              ctrl_i,
    input  logic                       valid_i,       // word of the flags was valid
    input  logic          [   Par-1:0] fail_i,        // slicer-error flags, edge 9
    output logic                       load_o,        // load the frequency on this edge, registered
    output logic                       kick_o,        // one step and the frequency on this edge
    output logic signed   [ FreqW-1:0] load_value_o,
    output logic                       locked_o,
    output logic          [ FailW-1:0] best_o,
    output logic          [CountW-1:0] fail_count_o,  // failure count of the flags, edge 9
    output logic          [CountW-1:0] fail_word_o    // failure count of the word, added now
);

  localparam int unsigned DwellW = 16;
  localparam int unsigned KickEdges = 32;  // half a UI at one step a word

  typedef logic signed [FreqW-1:0] freq_t;
  typedef logic [FreqW-2:0] mag_t;
  typedef logic [FailW-1:0] fail_t;

  // Only the search fields are read here.
  logic unused_ctrl;

  assign unused_ctrl = ^{ctrl_i.manual, ctrl_i.manual_code, ctrl_i.freeze, ctrl_i.fast,
                         ctrl_i.integral_en, ctrl_i.kp_fast, ctrl_i.ki_fast, ctrl_i.kp_slow,
                         ctrl_i.ki_slow, ctrl_i.lead_fast, ctrl_i.lead_slow, ctrl_i.gain_trim,
                         ctrl_i.density_floor, ctrl_i.freq_write, ctrl_i.freq_value,
                         ctrl_i.lock_error, ctrl_i.phase_window, ctrl_i.phase_threshold,
                         ctrl_i.sweep, ctrl_i.trust, ctrl_i.trust_limit};

  // FAILURE COUNT OF A WORD (EDGE 10)
  // The count is registered once more before the search adds it, so the
  // count of a word reaches the search one edge after its proportional term.
  // A word that was not valid counts every slot, and so does the register
  // under the datapath reset.
  localparam logic [CountW-1:0] AllSlots = CountW'(Par);

  logic [CountW-1:0] fail_count;
  logic [CountW-1:0] fail_word_q;

  always_comb begin
    fail_count = '0;
    for (int k = 0; k < Par; k++) begin
      fail_count = fail_count + CountW'(fail_i[k]);
    end
  end

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      fail_word_q <= AllSlots;
    end else begin
      fail_word_q <= valid_i ? fail_count : AllSlots;
    end
  end

  // SEARCH STATE
  logic               active_q;
  logic               approach_q;  // walking the grid again toward the best point
  logic               retry_q;  // the best point is dwelt on again after a kick
  logic               locked_q;
  logic  [DwellW-1:0] dwell_q;
  fail_t              fail_q;
  mag_t               grid_mag_q;
  logic               grid_neg_q;
  fail_t              best_q;
  mag_t               best_mag_q;
  logic               best_neg_q;

  // DWELL AND FAILURE SUM
  logic               dwell_done;
  logic               fail_half;
  fail_t              fail_word;
  logic  [   FailW:0] fail_sum;
  fail_t              total;

  always_comb begin
    // The dwell ends at index max(search_dwell, 1) - 1, tested without a
    // decrement of the field.
    dwell_done = ({1'b0, dwell_q} + 1'b1) >= {1'b0, ctrl_i.search_dwell};
    fail_half  = dwell_q >= (ctrl_i.search_dwell >> 1);
    fail_word  = FailW'(fail_word_q);
    fail_sum   = {1'b0, fail_q} + {1'b0, (fail_half ? fail_word : '0)};
    total      = fail_sum[FailW] ? '1 : fail_sum[FailW-1:0];  // new failure sum of the dwell
  end

  // GRID
  // The pass runs 0, +s, +2s, ... , +ns, -ns, ... , -2s, -s, so every point
  // but -ns follows its neighbour and starts with the phase that the loop
  // held there, and the next pass enters 0 from -s. At the line's own point
  // the loop holds its phase, and one carried over from an unrelated point
  // can rest in the detector's flat region off the eye for the whole dwell.
  // A step of 0 ends the pass at the point it meets, which also ends a pass
  // whose step was cleared midway.
  logic  [FreqW-1:0] grid_step_sum;
  logic  [FreqW-1:0] grid_step_down;  // m - s, modulo 2^FreqW
  logic              step_zero;
  logic              step_out;  // m + s leaves the range
  logic              step_over;  // s alone leaves the range
  logic              mag_over;  // m alone leaves the range
  logic              down_over;  // m - s leaves the range
  freq_t             step_value;
  freq_t             mag_value;
  freq_t             down_value;
  logic              point_first;
  logic              point_last;
  logic              point_best;
  mag_t              grid_next_mag;
  logic              grid_next_neg;
  freq_t             grid_next_value;

  always_comb begin
    grid_step_sum = {1'b0, grid_mag_q} + FreqW'(ctrl_i.search_step);
    grid_step_down = {1'b0, grid_mag_q} - FreqW'(ctrl_i.search_step);
    step_zero = (ctrl_i.search_step == '0);
    step_out = (grid_step_sum > FreqW'(FreqMax));
    step_over = (FreqW'(ctrl_i.search_step) > FreqW'(FreqMax));
    mag_over = ({1'b0, grid_mag_q} > FreqW'(FreqMax));
    step_value = step_over ? FreqW'(FreqMax) : FreqW'(ctrl_i.search_step);
    down_over = (grid_step_down > FreqW'(FreqMax));
    mag_value = mag_over ? FreqW'(FreqMax) : {1'b0, grid_mag_q};
    down_value = down_over ? FreqW'(FreqMax) : grid_step_down;
    point_first = (grid_mag_q == '0);
    point_last = step_zero || (grid_neg_q && ({1'b0, grid_mag_q} <= FreqW'(ctrl_i.search_step)));
    point_best = (grid_mag_q == best_mag_q) && (grid_neg_q == best_neg_q);

    // Every next value is within the range: m + s is taken only when it stays
    // within it, and m and m - s are clamped. m can lie above the clamp after
    // a step above it, or after the step is rewritten in the negative half.
    // A 16-bit step is always below the clamp of P = 128, so there the
    // clamp of s folds away.
    if (point_first) begin
      grid_next_mag   = (FreqW - 1)'(ctrl_i.search_step);
      grid_next_neg   = 1'b0;
      grid_next_value = step_value;
    end else if (!grid_neg_q && !step_out) begin
      grid_next_mag   = grid_step_sum[FreqW-2:0];
      grid_next_neg   = 1'b0;
      grid_next_value = grid_step_sum;
    end else if (!grid_neg_q) begin
      grid_next_mag   = grid_mag_q;
      grid_next_neg   = 1'b1;
      grid_next_value = -mag_value;
    end else begin
      grid_next_mag   = grid_step_down[FreqW-2:0];
      grid_next_neg   = 1'b1;
      grid_next_value = -down_value;
    end
  end

  // REPEAT BOUND
  // The bound of the repeated dwell is registered, one edge behind b, so
  // that its adds stay off the frequency load. b holds during an approach.
  logic [FailW+1:0] repeat_bound_q;  // b + b/2 + search_dwell/2

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repeat_bound_q <= '0;
    end else begin
      repeat_bound_q <= (FailW + 2)'(best_q) + (FailW + 2)'(best_q >> 1) +
          (FailW + 2)'(ctrl_i.search_dwell >> 1);
    end
  end

  // ROOM R - C - F
  // R + ~c + ~F + 2 is reduced by full adders, the constant row folding away,
  // and added in a prefix tree, because synthesis builds the plain
  // three-input difference as a ripple chain, which misses the clock. Only
  // its sign is used.
  localparam int unsigned RoomW = FailW + 3;

  typedef logic [RoomW-1:0] room_t;

  room_t [3:0] room_rows;  // R, ~c, ~F and the constant 2
  room_t       room_sum_row;
  room_t       room_carry_row;
  room_t       repeat_room;

  assign room_rows = {RoomW'(2), ~RoomW'(fail_word), ~RoomW'(fail_q), RoomW'(repeat_bound_q)};

  nrx_csa_reduce #(
      .Rows(4),
      .SumW(RoomW)
  ) u_room_reduce (
      .rows_i (room_rows),
      .sum_o  (room_sum_row),
      .carry_o(room_carry_row)
  );

  nrx_prefix_add #(
      .SumW(RoomW)
  ) u_room_add (
      .augend_i(room_sum_row),
      .addend_i(room_carry_row),
      .sum_o   (repeat_room)
  );

  // END OF A POINT
  // Each test of the ending point's count is formed for both increments,
  // beside the dwell compares, and the dwell half only selects, so the end of
  // a point does not wait for the half test ahead of the add. The limit is
  // below the saturated count, so the limit tests use the unsaturated sum.
  logic [FailW:0] fail_with_word;
  fail_t total_with_word;
  logic better_with_word;
  logic better_without;
  logic within_with_word;
  logic within_without;
  logic best_within_limit;
  logic better;
  fail_t best_next;
  logic best_within;  // best count after this point within the limit
  logic total_within;
  logic repeat_with_word;
  logic repeat_without;
  logic repeat_within;
  logic advance;  // go on to the next grid point
  logic restart;  // start a new survey at +0
  logic again;  // kick and dwell on the best point again
  logic lock;

  always_comb begin
    fail_with_word = {1'b0, fail_q} + {1'b0, fail_word};
    total_with_word = fail_with_word[FailW] ? '1 : fail_with_word[FailW-1:0];
    better_with_word = point_first || (total_with_word < best_q);
    better_without = point_first || (fail_q < best_q);
    within_with_word = fail_with_word <= (FailW + 1)'(ctrl_i.lock_limit);
    within_without = fail_q <= FailW'(ctrl_i.lock_limit);
    best_within_limit = best_q <= FailW'(ctrl_i.lock_limit);

    better = fail_half ? better_with_word : better_without;
    best_next = better ? total : best_q;
    total_within = fail_half ? within_with_word : within_without;

    // R - c - F as one three-input sum, whose sign is the test, so the
    // compare does not wait for the add of c and F.
    repeat_with_word = !repeat_room[RoomW-1];
    repeat_without = (FailW + 2)'(fail_q) <= repeat_bound_q;
    repeat_within = fail_half ? repeat_with_word : repeat_without;
    best_within = better ? total_within : best_within_limit;

    advance = 1'b0;
    restart = 1'b0;
    again = 1'b0;
    lock = 1'b0;
    if (!approach_q) begin
      if (!point_last) begin
        advance = 1'b1;
      end else begin
        restart = 1'b1;  // to the approach or to a new survey
      end
    end else if (point_best) begin
      lock    = repeat_within;
      again   = !repeat_within && !retry_q;
      restart = !repeat_within && retry_q;
    end else if (!point_last) begin
      advance = 1'b1;
    end else begin
      restart = 1'b1;
    end
  end

  // FREQUENCY LOAD
  // The load and its value are registered, so the frequency takes a point's
  // value on the edge after the point's decision and loads from a register.
  logic  point_end;
  logic  load;
  freq_t load_value;
  logic  load_q;
  freq_t load_value_q;

  assign point_end = ctrl_i.search && active_q && !locked_q && dwell_done;

  // PHASE KICK
  // A loop that rests at a false null of the detector half a UI from the eye
  // centre fails the repeated dwell. The first edges of the dwell after such a
  // failure move the code by half a UI against the line, which puts the loop
  // back in reach of the true null.
  assign kick_o = ctrl_i.search && active_q && approach_q && retry_q && !locked_q &&
      (dwell_q < DwellW'(KickEdges));

  always_comb begin
    load       = (ctrl_i.search && !active_q) || (point_end && (advance || restart));
    load_value = (point_end && advance) ? grid_next_value : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q       <= 1'b0;
      load_value_q <= '0;
    end else begin
      load_q       <= dp_rst_ni && load;
      load_value_q <= load_value;
    end
  end

  // STATE UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      approach_q <= 1'b0;
      retry_q    <= 1'b0;
      locked_q   <= 1'b0;
      dwell_q    <= '0;
      fail_q     <= '0;
      grid_mag_q <= '0;
      grid_neg_q <= 1'b0;
      best_q     <= '0;
      best_mag_q <= '0;
      best_neg_q <= 1'b0;
    end else if (!dp_rst_ni || !ctrl_i.search) begin
      active_q   <= 1'b0;
      approach_q <= 1'b0;
      retry_q    <= 1'b0;
      locked_q   <= 1'b0;
      dwell_q    <= '0;
      fail_q     <= '0;
      grid_mag_q <= '0;
      grid_neg_q <= 1'b0;
      best_q     <= '0;
      best_mag_q <= '0;
      best_neg_q <= 1'b0;
    end else if (!active_q) begin
      active_q   <= 1'b1;
      approach_q <= 1'b0;
      retry_q    <= 1'b0;
      dwell_q    <= '0;
      fail_q     <= '0;
      grid_mag_q <= '0;
      grid_neg_q <= 1'b0;
    end else if (!locked_q) begin
      if (dwell_done) begin
        dwell_q <= '0;
        fail_q  <= '0;
        if (!approach_q) begin
          best_q <= best_next;
          if (better) begin
            best_mag_q <= grid_mag_q;
            best_neg_q <= grid_neg_q;
          end
        end
        if (advance) begin
          grid_mag_q <= grid_next_mag;
          grid_neg_q <= grid_next_neg;
        end
        if (restart) begin
          grid_mag_q <= '0;
          grid_neg_q <= 1'b0;
          approach_q <= !approach_q && point_last && best_within;
          retry_q    <= 1'b0;
        end
        if (again) begin
          retry_q <= 1'b1;
        end
        if (lock) begin
          locked_q <= 1'b1;
        end
      end else begin
        dwell_q <= dwell_q + 1'b1;
        fail_q  <= total;
      end
    end
  end

  // OUTPUTS
  assign load_o       = load_q;
  assign load_value_o = load_value_q;
  assign locked_o     = locked_q;
  assign best_o       = best_q;
  assign fail_count_o = fail_count;
  assign fail_word_o  = fail_word_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  locked_in_search_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) locked_q |-> active_q && approach_q);

  load_in_search_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> ctrl_i.search);

  load_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load |-> (load_value <= FreqW'(FreqMax)) && (load_value >= -FreqW'(FreqMax)));

  one_outcome_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) point_end |-> $onehot(
      {advance, restart, again, lock}
  ));

  retry_in_approach_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retry_q |-> active_q && approach_q);

  repeat_sign_a :
  assert property (@(posedge clk_i) !$isunknown(
      {repeat_bound_q, fail_q, fail_word}
  ) |-> (repeat_with_word ==
         ((FailW + 3)'(fail_q) + (FailW + 3)'(fail_word) <= (FailW + 3)'(repeat_bound_q))));
`endif

endmodule
