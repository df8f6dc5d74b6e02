// Clock-recovery frequency search: grid, dwell and failure count.
module nrx_cdr_search
  import nrx_pkg::*;
#(
    parameter int unsigned CountW  = 8,
    parameter int unsigned Par     = 128,
    parameter int unsigned FreqW   = 19,
    parameter int signed   FreqMax = 161061
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       dp_rst_ni,
    input  nrx_cdr_ctrl_t              ctrl_i,
    input  logic                       valid_i,       // word at edge 9 was valid
    input  logic          [CountW-1:0] fail_count_i,
    output logic                       load_o,        // load the grid value on this edge
    output logic signed   [ FreqW-1:0] load_value_o,
    output logic                       locked_o
);

  localparam int unsigned FailW = 24;
  localparam int unsigned DwellW = 16;

  function automatic logic signed [FreqW-1:0] clamp_freq(logic signed [NRX_CDR_REG_W-1:0] value);
    if (value > NRX_CDR_REG_W'(FreqMax)) return FreqW'(FreqMax);
    if (value < -NRX_CDR_REG_W'(FreqMax)) return -FreqW'(FreqMax);
    return FreqW'(value);
  endfunction

  // Only the search fields are read here.
  logic unused_ctrl;

  assign unused_ctrl = ^{ctrl_i.manual, ctrl_i.manual_code, ctrl_i.freeze, ctrl_i.fast,
                         ctrl_i.integral_en, ctrl_i.kp_fast, ctrl_i.ki_fast, ctrl_i.kp_slow,
                         ctrl_i.ki_slow, ctrl_i.lead_fast, ctrl_i.lead_slow, ctrl_i.gain_trim,
                         ctrl_i.density_floor, ctrl_i.freq_write, ctrl_i.freq_value,
                         ctrl_i.lock_error};

  // FREQUENCY SEARCH
  logic              search_active_q;
  logic              search_locked_q;
  logic [DwellW-1:0] dwell_q;
  logic [ FailW-1:0] fail_q;
  logic [ FreqW-2:0] grid_mag_q;
  logic              grid_neg_q;
  logic [DwellW-1:0] dwell_last;
  logic              fail_half;
  logic [ FailW-1:0] fail_word;
  logic [ FailW-1:0] fail_add;
  logic              fail_over;
  logic [   FailW:0] fail_sum;
  logic [ FailW-1:0] fail_next;
  logic              dwell_done;
  logic [ FreqW-2:0] grid_next_mag;
  logic              grid_next_neg;
  logic              search_load;

  always_comb begin
    dwell_last = (ctrl_i.search_dwell == '0) ? '0 : ctrl_i.search_dwell - 1'b1;
    dwell_done = (dwell_q >= dwell_last);

    fail_half = dwell_q >= (ctrl_i.search_dwell >> 1);
    fail_word = valid_i ? FailW'(fail_count_i) : FailW'(Par);
    fail_add = fail_half ? fail_word : '0;
    fail_sum = {1'b0, fail_q} + {1'b0, fail_add};
    fail_next = fail_sum[FailW] ? '1 : fail_sum[FailW-1:0];

    // The limit is below the saturated count, so the lock test can use the
    // unsaturated sum. Both outcomes are formed beside the dwell compares.
    fail_over = fail_half ?
        ({1'b0, fail_q} + {1'b0, fail_word}) > (FailW + 1)'(ctrl_i.lock_limit) :
        fail_q > FailW'(ctrl_i.lock_limit);

    grid_next_mag = grid_mag_q;
    grid_next_neg = 1'b0;
    if (grid_mag_q == '0) begin
      grid_next_mag = (FreqW - 1)'(ctrl_i.search_step);
    end else if (!grid_neg_q) begin
      grid_next_neg = 1'b1;
    end else if (grid_mag_q + FreqW'(ctrl_i.search_step) > FreqW'(FreqMax)) begin
      grid_next_mag = '0;
    end else begin
      grid_next_mag = grid_mag_q + (FreqW - 1)'(ctrl_i.search_step);
    end

    search_load = 1'b0;
    if (ctrl_i.search && !search_active_q) begin
      search_load = 1'b1;
    end else if (ctrl_i.search && !search_locked_q && dwell_done && fail_over) begin
      search_load = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_active_q <= 1'b0;
      search_locked_q <= 1'b0;
      dwell_q         <= '0;
      fail_q          <= '0;
      grid_mag_q      <= '0;
      grid_neg_q      <= 1'b0;
    end else if (!dp_rst_ni || !ctrl_i.search) begin
      search_active_q <= 1'b0;
      search_locked_q <= 1'b0;
      dwell_q         <= '0;
      fail_q          <= '0;
      grid_mag_q      <= '0;
      grid_neg_q      <= 1'b0;
    end else if (!search_active_q) begin
      search_active_q <= 1'b1;
      dwell_q         <= '0;
      fail_q          <= '0;
      grid_mag_q      <= '0;
      grid_neg_q      <= 1'b0;
    end else if (!search_locked_q) begin
      if (dwell_done) begin
        dwell_q <= '0;
        fail_q  <= '0;
        if (!fail_over) begin
          search_locked_q <= 1'b1;
        end else begin
          grid_mag_q <= grid_next_mag;
          grid_neg_q <= grid_next_neg;
        end
      end else begin
        dwell_q <= dwell_q + 1'b1;
        fail_q  <= fail_next;
      end
    end
  end

  // GRID VALUE
  // The next grid point, clamped case by case: a first step is below the
  // limit, and a step up is taken only when it stays within it, so only
  // the flipped point needs the clamp, and that from the register alone.
  // Grid values pass through the same clamp as a register write, so the
  // frequency stays in range from any search state.
  logic        [FreqW-1:0] grid_step_sum;
  logic signed [FreqW-1:0] grid_next;

  always_comb begin
    grid_step_sum = {1'b0, grid_mag_q} + FreqW'(ctrl_i.search_step);
    if (!search_active_q) begin
      grid_next = '0;
    end else if (grid_mag_q == '0) begin
      grid_next = FreqW'(ctrl_i.search_step);
    end else if (!grid_neg_q) begin
      grid_next = clamp_freq(-NRX_CDR_REG_W'(grid_mag_q));
    end else if (grid_step_sum > FreqW'(FreqMax)) begin
      grid_next = '0;
    end else begin
      grid_next = grid_step_sum;
    end
  end

  // OUTPUTS
  assign load_o       = search_load;
  assign load_value_o = grid_next;
  assign locked_o     = search_locked_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  locked_in_search_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) search_locked_q |-> search_active_q);

  load_in_search_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) search_load |-> ctrl_i.search);
`endif

endmodule
