// Checks that an acquisition ends in data mode or failure within the acquisition limit.
module nrx_seq_progress_check
  import nrx_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  dp_rst_ni,
    input logic                  restart_i,
    input logic           [31:0] acq_limit_i,
    input nrx_seq_state_e        state_i
);

  localparam int unsigned CountW = 33;

  // EDGES SINCE THE ACQUISITION STARTED
  // An acquisition starts at every edge taken outside DETECT to TARGET and at
  // every restart, so elapsed_q counts the edges of the current acquisition.
  // limit_q is the largest limit programmed since it started.
  logic              acquiring;
  logic              started;
  logic [CountW-1:0] elapsed_q = '0;
  logic [      31:0] limit_q = '0;

  assign acquiring = (state_i >= NRX_SEQ_DETECT) && (state_i <= NRX_SEQ_TARGET);
  assign started   = restart_i || !acquiring;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elapsed_q <= '0;
      limit_q   <= '0;
    end else if (!dp_rst_ni || started) begin
      elapsed_q <= '0;
      limit_q   <= acq_limit_i;
    end else begin
      if (elapsed_q != '1) begin
        elapsed_q <= elapsed_q + 1'b1;
      end
      if (acq_limit_i > limit_q) begin
        limit_q <= acq_limit_i;
      end
    end
  end

  // PROPERTIES
  // After limit edges of acquisition the state must have left DETECT to TARGET,
  // so the lane is in data mode or failure by edge limit + 1.
  logic progress_ok;

  assign progress_ok = !rst_ni || !dp_rst_ni || !acquiring || (elapsed_q <= CountW'(limit_q));

`ifdef FORMAL
  always_comb begin
    assert (progress_ok);
  end

  always_comb begin
    cover (rst_ni && dp_rst_ni && state_i == NRX_SEQ_DATA);
    cover (rst_ni && dp_rst_ni && acquiring && elapsed_q == CountW'(limit_q) && limit_q == 32'd8);
  end
`else
  seq_progress_a :
  assert property (@(posedge clk_i) progress_ok)
  else
    $error(
        "sequencer progress: still acquiring %0d edges after the start, limit %0d",
        elapsed_q,
        limit_q
    );
`endif

endmodule
