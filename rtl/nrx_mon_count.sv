// Saturating event and error counters of the monitor, with snapshots.
module nrx_mon_count
  import nrx_pkg::*;
#(
    parameter int unsigned COUNTERS = NRX_MON_COUNTERS,
    parameter int unsigned INC_W    = 9
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic [COUNTERS-1:0][    INC_W-1:0] inc_i,
    input  logic [COUNTERS-1:0]                read_clear_i,
    input  logic                               capture_i,
    input  logic                               clear_i,
    output logic [COUNTERS-1:0][NRX_CNT_W-1:0] count_o,
    output logic [COUNTERS-1:0][NRX_CNT_W-1:0] snap_o,
    output logic [COUNTERS-1:0]                saturated_o,
    output logic                               saturate_event_o
);

  typedef logic [NRX_CNT_W-1:0] count_t;

  localparam count_t CountMax = '1;

  // NEXT COUNT
  // An increment reaches the upper bits only as the carry of the low ones, so
  // the upper bits take their increment in parallel, and a counter saturates
  // or reaches its maximum only from its top values. The clear comes late from
  // the bus, so it only selects at the end.
  localparam int unsigned UpperW = NRX_CNT_W - INC_W;

  count_t [COUNTERS-1:0] count_q;
  count_t [COUNTERS-1:0] snap_q;
  count_t [COUNTERS-1:0] count_next;
  logic   [COUNTERS-1:0] reaches_max;

  always_comb begin
    for (int c = 0; c < COUNTERS; c++) begin
      logic   [   INC_W:0] low_sum;
      logic   [UpperW-1:0] upper;
      logic                upper_ones;
      count_t              added;

      low_sum    = {1'b0, count_q[c][INC_W-1:0]} + {1'b0, inc_i[c]};
      upper      = count_q[c][NRX_CNT_W-1:INC_W];
      upper_ones = &upper;
      if (low_sum[INC_W] && upper_ones) begin
        added = CountMax;
      end else begin
        added = {low_sum[INC_W] ? upper + 1'b1 : upper, low_sum[INC_W-1:0]};
      end
      count_next[c] = (clear_i || read_clear_i[c]) ? count_t'(inc_i[c]) : added;
      reaches_max[c] = !clear_i && !read_clear_i[c] && upper_ones &&
          (count_q[c][INC_W-1:0] != '1) && (low_sum >= (INC_W + 1)'({INC_W{1'b1}}));
    end
  end

  // REGISTERS
  logic saturate_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q          <= '0;
      snap_q           <= '0;
      saturate_event_q <= 1'b0;
    end else begin
      count_q          <= count_next;
      saturate_event_q <= |reaches_max;
      if (capture_i) begin
        snap_q <= count_q;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < COUNTERS; c++) begin
      saturated_o[c] = (count_q[c] == CountMax);
    end
  end

  assign count_o          = count_q;
  assign snap_o           = snap_q;
  assign saturate_event_o = saturate_event_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar c = 0; c < COUNTERS; c++) begin : g_count_checks
    count_saturates_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        count_q[c] == CountMax && !clear_i && !read_clear_i[c] |=> count_q[c] == CountMax)
    else $error("nrx_mon_count: counter %0d wrapped", c);

    count_keeps_increment_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        clear_i || read_clear_i[c] |=> count_q[c] == count_t'($past(
        inc_i[c]
    )))
    else $error("nrx_mon_count: counter %0d lost the increment of its clearing edge", c);

    count_never_falls_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !clear_i && !read_clear_i[c] |=> count_q[c] >= $past(
        count_q[c]
    ))
    else $error("nrx_mon_count: counter %0d fell without a clear", c);
  end

  snapshot_takes_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) capture_i |=> snap_q == $past(count_q))
  else $error("nrx_mon_count: snapshot is not the count before the capture");
`endif

endmodule
