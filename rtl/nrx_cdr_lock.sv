// Clock-recovery phase-lock indication and tracking kick from windows of words.
module nrx_cdr_lock
  import nrx_pkg::*;
#(
    parameter int unsigned Par        = 128,
    parameter int unsigned TermW      = 16,              // proportional term
    parameter int unsigned FailCountW = $clog2(Par + 1)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           dp_rst_ni,
    input  nrx_cdr_ctrl_t                  ctrl_i,
    input  logic signed   [     TermW-1:0] prop_i,     // proportional term of the word at edge 9
    input  logic                           live_i,     // that word was valid and not gated
    input  logic          [FailCountW-1:0] fail_i,     // failure count that the search adds now
    input  logic                           held_i,     // the trust gate is over its limit on this edge
    output logic                           locked_o,
    output logic                           kick_o,     // one step and the frequency on this edge
    output logic                           lean_o      // trust gate released: two stuck windows leaned alike
);

  localparam int unsigned WindowW = 4;  // log2 of the window length
  localparam int unsigned CountW = (1 << WindowW) - 1;
  localparam int unsigned ThresholdW = 16;
  localparam int unsigned SumW = TermW + CountW;
  localparam int unsigned BoundW = ThresholdW + CountW;
  localparam int unsigned FailSumW = FailCountW + CountW;
  localparam int unsigned KickEdges = 32;  // half a UI at one step a word
  localparam int unsigned KickW = $clog2(KickEdges + 1);
  localparam int unsigned KickShift = 3;  // more than one slot in 8 failed

  typedef logic signed [SumW-1:0] sum_t;
  typedef logic [FailSumW-1:0] fail_sum_t;

  // Only the mode and phase-lock fields are read here.
  logic unused_ctrl;

  assign unused_ctrl = ^{ctrl_i.manual_code, ctrl_i.fast, ctrl_i.integral_en, ctrl_i.kp_fast,
                         ctrl_i.ki_fast, ctrl_i.kp_slow, ctrl_i.ki_slow, ctrl_i.lead_fast,
                         ctrl_i.lead_slow, ctrl_i.gain_trim, ctrl_i.density_floor,
                         ctrl_i.freq_write, ctrl_i.freq_value, ctrl_i.search_step,
                         ctrl_i.search_dwell, ctrl_i.lock_error, ctrl_i.lock_limit,
                         ctrl_i.trust, ctrl_i.trust_limit};

  // WINDOW SUMS
  logic      [CountW-1:0] count_q;
  sum_t                   sum_q;
  fail_sum_t              fail_sum_q;
  logic                   live_q;  // every word of the window so far was live
  logic                   held_q;  // the trust gate was over its limit on every edge so far
  logic      [ KickW-1:0] kick_q;  // kick edges still to come
  logic                   clear;
  logic                   kicking;
  logic                   window_end;
  sum_t                   sum_next;
  fail_sum_t              fail_sum_next;
  logic                   live_next;
  logic                   held_next;
  logic      [   TermW:0] low_sum;
  logic      [CountW-1:0] high_next;

  // The sum is added in two parts split at the term's width. The upper part
  // can only move by one, so the carry of the lower add and the term's sign
  // choose among the steps of the register, which keeps the carry chain short.
  always_comb begin
    clear = ctrl_i.search || ctrl_i.manual || ctrl_i.freeze || ctrl_i.sweep;
    kicking = (kick_q != '0);
    window_end = (count_q == CountW'((32'd1 << ctrl_i.phase_window) - 1));
    low_sum = {1'b0, sum_q[TermW-1:0]} + {1'b0, prop_i};
    if (low_sum[TermW] && !prop_i[TermW-1]) begin
      high_next = sum_q[SumW-1:TermW] + 1'b1;
    end else if (!low_sum[TermW] && prop_i[TermW-1]) begin
      high_next = sum_q[SumW-1:TermW] - 1'b1;
    end else begin
      high_next = sum_q[SumW-1:TermW];
    end
    sum_next = {high_next, low_sum[TermW-1:0]};
    fail_sum_next = fail_sum_q + FailSumW'(fail_i);
    live_next = live_q && live_i;
    held_next = held_q && held_i;
  end

  // The window totals are registered and tested on the next edge, because
  // the add, the magnitude and the compare do not fit one edge.
  sum_t      total_q;
  fail_sum_t fail_total_q;
  logic      total_live_q;
  logic      total_held_q;
  logic      judge_q;
  logic      locked_q;
  logic      lean_q;
  logic      stuck_q;       // the last window tested was stuck
  logic      stuck_down_q;  // and leaned downward

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      sum_q      <= '0;
      fail_sum_q <= '0;
      live_q     <= 1'b1;
      held_q     <= 1'b1;
      judge_q    <= 1'b0;
    end else if (!dp_rst_ni || clear || kicking) begin
      count_q    <= '0;
      sum_q      <= '0;
      fail_sum_q <= '0;
      live_q     <= 1'b1;
      held_q     <= 1'b1;
      judge_q    <= 1'b0;
    end else if (window_end) begin
      count_q    <= '0;
      sum_q      <= '0;
      fail_sum_q <= '0;
      live_q     <= 1'b1;
      held_q     <= 1'b1;
      judge_q    <= 1'b1;
    end else begin
      count_q    <= count_q + 1'b1;
      sum_q      <= sum_next;
      fail_sum_q <= fail_sum_next;
      live_q     <= live_next;
      held_q     <= held_next;
      judge_q    <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (window_end) begin
      total_q      <= sum_next;
      fail_total_q <= fail_sum_next;
      total_live_q <= live_next;
      total_held_q <= held_next;
    end
  end

  // WINDOW TEST
  // A window that passes while the loop is locked, but fails more than one
  // slot in 8, marks a rest at the detector's false null half a UI from the
  // eye centre. It kicks the phase half a UI instead of holding the lock.
  // A window at or over the bound on which the trust gate held every edge is
  // stuck. Two stuck windows in a row leaning the same way show a frequency
  // that the gate keeps off the line, and release the gate until the next
  // test. A single one is the phase settling after a kick or a step.
  localparam fail_sum_t SlotsPerWord = FailSumW'(Par);

  logic      [  SumW-1:0] magnitude;
  logic      [BoundW-1:0] bound;
  logic                   below_bound;
  fail_sum_t              fail_bound;
  logic                   passed;
  logic                   stuck;
  logic                   down;
  logic                   steady;
  logic                   kick_start;

  always_comb begin
    magnitude   = total_q[SumW-1] ? $unsigned(-total_q) : $unsigned(total_q);
    bound       = BoundW'(ctrl_i.phase_threshold) << ctrl_i.phase_window;
    below_bound = (magnitude < bound);
    fail_bound  = (SlotsPerWord << ctrl_i.phase_window) >> KickShift;
    passed      = total_live_q && below_bound;
    stuck       = total_held_q && !below_bound;
    down        = total_q[SumW-1];
    steady      = stuck && stuck_q && (down == stuck_down_q);
    kick_start  = judge_q && passed && locked_q && (fail_total_q > fail_bound);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q     <= 1'b0;
      lean_q       <= 1'b0;
      stuck_q      <= 1'b0;
      stuck_down_q <= 1'b0;
      kick_q       <= '0;
    end else if (!dp_rst_ni || clear) begin
      locked_q     <= 1'b0;
      lean_q       <= 1'b0;
      stuck_q      <= 1'b0;
      stuck_down_q <= 1'b0;
      kick_q       <= '0;
    end else if (kicking) begin
      locked_q     <= 1'b0;
      lean_q       <= 1'b0;
      stuck_q      <= 1'b0;
      stuck_down_q <= 1'b0;
      kick_q       <= kick_q - 1'b1;
    end else if (judge_q) begin
      locked_q     <= passed && !kick_start;
      lean_q       <= steady;
      stuck_q      <= stuck;
      stuck_down_q <= down;
      kick_q       <= kick_start ? KickW'(KickEdges) : '0;
    end
  end

  assign locked_o = locked_q;
  assign kick_o   = kicking;
  assign lean_o   = lean_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  locked_cleared_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!dp_rst_ni || clear) |=> !locked_q);

  window_restart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      window_end && dp_rst_ni && !clear && !kicking |=> (count_q == '0) && (sum_q == '0) && judge_q);

  kick_unlocked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kicking |-> !locked_q);

  kick_length_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dp_rst_ni && !clear && kick_start |=> kick_q == KickW'(KickEdges));

  logic over_bound;  // a judged stuck window after a stuck window leaning the same way

  assign over_bound = judge_q && steady;

  lean_cleared_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !dp_rst_ni || clear || kicking |=> !lean_q);

  lean_judged_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dp_rst_ni && !clear && !kicking && judge_q |=> lean_q == $past(
      over_bound
  ));

  lean_rise_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(lean_q) |-> $past(over_bound));
`endif

endmodule
