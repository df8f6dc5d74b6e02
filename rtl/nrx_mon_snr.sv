// Signal and error power sums over a programmed window of words.
module nrx_mon_snr
  import nrx_pkg::*;
#(
    parameter int unsigned PAR = 128
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 dp_rst_ni,
    input  logic                                                 valid_i,
    input  logic [       PAR-1:0][   NRX_Y_W-1:0]                y_i,
    input  logic [       PAR-1:0][ NRX_SYM_W-1:0]                symbol_i,
    input  logic [       PAR-1:0][ NRX_SYM_W-1:0]                previous_i,
    input  logic [NRX_LEVELS-1:0][NRX_LEVELS-1:0][NRX_THR_W-1:0] reference_i,
    input  logic                                                 start_i,
    input  logic [           4:0]                                window_i,
    output logic [ NRX_SNR_W-1:0]                                signal_o,
    output logic [ NRX_SNR_W-1:0]                                error_o,
    output logic                                                 running_o,
    output logic                                                 done_o
);

  localparam int unsigned SquareW = 2 * NRX_Y_W - 1;  // (-128)^2 = 16384
  localparam int unsigned GroupSlots = 4;
  localparam int unsigned Groups = PAR / GroupSlots;
  localparam int unsigned GroupW = SquareW + $clog2(GroupSlots);
  localparam int unsigned WordW = SquareW + $clog2(PAR);
  localparam int unsigned WordCountW = 32;
  localparam logic [WordCountW-1:0] WordOne = 1;

  typedef logic signed [NRX_Y_W-1:0] sample_t;
  typedef logic signed [NRX_THR_W:0] wide_t;
  typedef logic [NRX_SNR_W-1:0] sum_t;

  localparam wide_t SampleMax = wide_t'(2 ** (NRX_Y_W - 1) - 1);
  localparam wide_t SampleMin = -wide_t'(2 ** (NRX_Y_W - 1));

  function automatic logic [SquareW-1:0] square(sample_t value);
    return SquareW'(value * value);
  endfunction

  // ERRORS
  sample_t [PAR-1:0] y_q;
  sample_t [PAR-1:0] error_q;
  logic              valid_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < PAR; k++) begin
      wide_t error;
      error = wide_t'(sample_t'(y_i[k])) -
          wide_t'($signed(reference_i[previous_i[k]][symbol_i[k]]));
      y_q[k] <= y_i[k];
      if (error > SampleMax) begin
        error_q[k] <= sample_t'(SampleMax);
      end else if (error < SampleMin) begin
        error_q[k] <= sample_t'(SampleMin);
      end else begin
        error_q[k] <= sample_t'(error);
      end
    end
  end

  // SQUARES AND GROUP SUMS
  logic [GroupW-1:0] signal_group_q[Groups];
  logic [GroupW-1:0] error_group_q [Groups];
  logic              group_valid_q;

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < Groups; g++) begin
      logic [GroupW-1:0] signal_sum;
      logic [GroupW-1:0] error_sum;
      signal_sum = '0;
      error_sum  = '0;
      for (int s = 0; s < GroupSlots; s++) begin
        signal_sum = signal_sum + GroupW'(square(y_q[g*GroupSlots+s]));
        error_sum  = error_sum + GroupW'(square(error_q[g*GroupSlots+s]));
      end
      signal_group_q[g] <= signal_sum;
      error_group_q[g]  <= error_sum;
    end
  end

  // WORD SUMS
  logic [WordW-1:0] signal_word_q;
  logic [WordW-1:0] error_word_q;
  logic             word_valid_q;

  always_ff @(posedge clk_i) begin
    logic [WordW-1:0] signal_sum;
    logic [WordW-1:0] error_sum;
    signal_sum = '0;
    error_sum  = '0;
    for (int g = 0; g < Groups; g++) begin
      logic [WordW-1:0] signal_part;
      logic [WordW-1:0] error_part;
      signal_part             = '0;
      error_part              = '0;
      signal_part[GroupW-1:0] = signal_group_q[g];
      error_part[GroupW-1:0]  = error_group_q[g];
      signal_sum              = signal_sum + signal_part;
      error_sum               = error_sum + error_part;
    end
    signal_word_q <= signal_sum;
    error_word_q  <= error_sum;
  end

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      valid_q       <= 1'b0;
      group_valid_q <= 1'b0;
      word_valid_q  <= 1'b0;
    end else begin
      valid_q       <= valid_i;
      group_valid_q <= valid_q;
      word_valid_q  <= group_valid_q;
    end
  end

  // WINDOW
  sum_t                  signal_q;
  sum_t                  error_sum_q;
  logic [WordCountW-1:0] words_q;
  logic [           4:0] window_q;
  logic                  running_q;
  logic                  done_q;
  logic [WordCountW-1:0] words_next;

  // A word sum reaches the upper bits only as the carry of the low ones, so
  // the upper bits take their increment in parallel and saturation needs
  // only that carry and whether they are all ones.
  function automatic sum_t add_saturated(sum_t sum, logic [WordW-1:0] word);
    logic [            WordW:0] low_sum;
    logic [NRX_SNR_W-WordW-1:0] upper;
    low_sum = {1'b0, sum[WordW-1:0]} + {1'b0, word};
    upper   = sum[NRX_SNR_W-1:WordW];
    if (low_sum[WordW] && (&upper)) begin
      return '1;
    end
    return {low_sum[WordW] ? upper + 1'b1 : upper, low_sum[WordW-1:0]};
  endfunction

  assign words_next = words_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      signal_q    <= '0;
      error_sum_q <= '0;
      words_q     <= '0;
      window_q    <= '0;
      running_q   <= 1'b0;
      done_q      <= 1'b0;
    end else if (start_i) begin
      signal_q    <= '0;
      error_sum_q <= '0;
      words_q     <= '0;
      window_q    <= window_i;
      running_q   <= 1'b1;
      done_q      <= 1'b0;
    end else if (running_q && word_valid_q) begin
      signal_q    <= add_saturated(signal_q, signal_word_q);
      error_sum_q <= add_saturated(error_sum_q, error_word_q);
      words_q     <= words_next;
      if (words_next == (WordOne << window_q)) begin
        running_q <= 1'b0;
        done_q    <= 1'b1;
      end
    end
  end

  assign signal_o  = signal_q;
  assign error_o   = error_sum_q;
  assign running_o = running_q;
  assign done_o    = done_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (PAR % GroupSlots == 0)
    else $error("nrx_mon_snr: P must be a multiple of the group size");
  end

  not_running_and_done_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(running_q && done_q))
  else $error("nrx_mon_snr: window running and done together");

  sums_hold_when_done_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q && !start_i |=> $stable(
      signal_q
  ) && $stable(
      error_sum_q
  ))
  else $error("nrx_mon_snr: sums moved after the window");

  window_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      running_q |-> words_q < (WordOne << window_q))
  else $error("nrx_mon_snr: window ran past its length");
`endif

endmodule
