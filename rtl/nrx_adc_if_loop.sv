// One background loop of the ADC interface: a value and its fraction for each sub-ADC.
module nrx_adc_if_loop #(
    parameter int unsigned              Subs       = 4,
    parameter int unsigned              ValueW     = 8,
    parameter bit                       Signed     = 1'b1,
    parameter logic        [ValueW-1:0] ResetValue = '0
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,           // keeps the values
    input  logic                        dp_rst_ni,        // stops the loop
    input  logic                        freeze_i,
    input  logic [     3:0]             step_i,
    input  logic                        hold_i,
    input  logic                        request_valid_i,
    input  logic [Subs-1:0]             up_i,
    input  logic [Subs-1:0]             down_i,
    input  logic [Subs-1:0]             write_i,
    input  logic [Subs-1:0][ValueW-1:0] write_value_i,
    output logic [Subs-1:0][ValueW-1:0] value_o,
    output logic                        run_o
);

  localparam int unsigned Frac = 16;
  localparam logic [ValueW-1:0] ValueMax = Signed ? {1'b0, {(ValueW - 1) {1'b1}}} : '1;
  localparam logic [ValueW-1:0] ValueMin = Signed ? {1'b1, {(ValueW - 1) {1'b0}}} : '0;

  // RUN FLAG
  // A loop that starts running clears its fractions, so an unfreeze or the
  // end of a datapath reset never steps a value.
  logic run_q;
  logic clear;
  logic update;

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= !freeze_i;
    end
  end

  assign clear  = !freeze_i && !run_q;
  assign update = !freeze_i && run_q && request_valid_i && !hold_i;
  assign run_o  = run_q;

  // STEP
  // A step of 2^step_i fraction LSBs is below one value LSB, so it carries
  // into the value by at most one. The value at its end of the range takes
  // the carry or borrow in its fraction instead.
  logic [Subs-1:0][ValueW-1:0] value_q;
  logic [Subs-1:0][  Frac-1:0] fraction_q;
  logic [Subs-1:0][ValueW-1:0] value_next;
  logic [Subs-1:0][  Frac-1:0] fraction_next;
  logic [  Frac:0]             step;

  assign step = (Frac + 1)'(1) << step_i;

  always_comb begin
    logic [Frac:0] raised;
    logic [Frac:0] lowered;
    for (int j = 0; j < Subs; j++) begin
      raised           = {1'b0, fraction_q[j]} + step;
      lowered          = {1'b0, fraction_q[j]} - step;
      value_next[j]    = value_q[j];
      fraction_next[j] = fraction_q[j];
      if (up_i[j]) begin
        fraction_next[j] = raised[Frac-1:0];
        if (raised[Frac]) begin
          if (value_q[j] == ValueMax) fraction_next[j] = '1;
          else value_next[j] = value_q[j] + 1'b1;
        end
      end else if (down_i[j]) begin
        fraction_next[j] = lowered[Frac-1:0];
        if (lowered[Frac]) begin
          if (value_q[j] == ValueMin) fraction_next[j] = '0;
          else value_next[j] = value_q[j] - 1'b1;
        end
      end
    end
  end

  // VALUES AND FRACTIONS
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Subs; j++) begin
      if (clear) fraction_q[j] <= '0;
      else if (update) fraction_q[j] <= fraction_next[j];
    end
  end

  // Writes come only while the loop is frozen
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= {Subs{ResetValue}};
    end else begin
      for (int j = 0; j < Subs; j++) begin
        if (write_i[j]) value_q[j] <= write_value_i[j];
        else if (update) value_q[j] <= value_next[j];
      end
    end
  end

  assign value_o = value_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) alive_q <= 1'b0;
    else alive_q <= 1'b1;
  end

  for (genvar j = 0; j < Subs; j++) begin : g_checks
    a_write_frozen :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !alive_q) write_i[j] |-> !run_q)
    else $error("nrx_adc_if_loop: value %0d written while its loop runs", j);

    a_request_one_way :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !alive_q)
        request_valid_i |-> !(up_i[j] && down_i[j]))
    else $error("nrx_adc_if_loop: value %0d asked to rise and fall", j);

    // The step is at most half a value LSB, so a value moves by one at most
    a_slew :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !alive_q) !$past(
        write_i[j]
    ) |-> (value_q[j] == $past(
        value_q[j]
    ) || value_q[j] == $past(
        value_q[j]
    ) + 1'b1 || value_q[j] == $past(
        value_q[j]
    ) - 1'b1))
    else $error("nrx_adc_if_loop: value %0d stepped by more than one", j);

    a_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !alive_q) $past(
        hold_i || freeze_i
    ) && !$past(
        write_i[j]
    ) |-> $stable(
        value_q[j]
    ))
    else $error("nrx_adc_if_loop: value %0d moved while held or frozen", j);
  end
`endif

endmodule
