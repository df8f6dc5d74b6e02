// Checks that every ADC word leaves as a PCS word exactly N edges after its input register.
module nrx_latency_check
  import nrx_pkg::*;
#(
    parameter nrx_cfg_t CFG = NRX_CFG_LL_P4
) (
    input logic clk_i,
    input logic rst_ni,  // synchronized port reset
    input logic dp_rst_ni,
    input logic adc_valid_i,
    input logic data_mode_i,
    input logic pcs_valid_i
);

  localparam int unsigned Latency = nrx_latency(CFG);
  localparam int unsigned CountW = $clog2(Latency + 2);

  // ENTERED WORDS
  // entered_q[d] is the ADC valid bit taken d edges ago. The PCS register
  // takes the data mode on the word's edge N, so the expected bit combines
  // the two there.
  logic [Latency-1:0] entered_q;
  logic               expected_q;

  always_ff @(posedge clk_i) begin
    entered_q  <= {entered_q[Latency-2:0], adc_valid_i};
    expected_q <= entered_q[Latency-1] && data_mode_i;
  end

  // EDGES SINCE THE DATAPATH RESET
  // quiet_q counts the edges at which the datapath reset was released, up to
  // N + 1. A word is owed to the PCS only when every edge from its input
  // register to its PCS register ran out of reset. known_q is set by a reset
  // or by N + 1 quiet edges, after which no stage holds a word from before.
  // Both start at zero because the check must hold from power-up.
  logic [CountW-1:0] quiet_q = '0;
  logic              known_q = 1'b0;
  logic              owed;

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      quiet_q <= '0;
      known_q <= 1'b1;
    end else begin
      if (quiet_q <= CountW'(Latency)) begin
        quiet_q <= quiet_q + CountW'(1);
      end
      if (quiet_q == CountW'(Latency)) begin
        known_q <= 1'b1;
      end
    end
  end

  assign owed = (quiet_q > CountW'(Latency));

  // PROPERTIES
`ifdef FORMAL
  always_comb begin
    if (dp_rst_ni && owed) begin
      assert (pcs_valid_i == expected_q);
    end
    if (dp_rst_ni && known_q) begin
      assert (!pcs_valid_i || expected_q);
    end
    if (!dp_rst_ni) begin
      assert (!pcs_valid_i);
    end
  end

  always_comb begin
    cover (dp_rst_ni && owed && pcs_valid_i);
    cover (dp_rst_ni && known_q && !owed && expected_q && !pcs_valid_i);
  end
`else
  latency_owed_a :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) owed |-> pcs_valid_i == expected_q)
  else $error("latency check: the PCS word does not match the ADC word N edges earlier");

  latency_no_extra_a :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) known_q && pcs_valid_i |-> expected_q)
  else $error("latency check: a PCS word left without an ADC word N edges earlier");

  // A random start can leave the synchronized port reset low with no edge, so
  // the flops behind it keep their start value until the first rising edge.
  // The port reset is therefore judged one edge after it is seen.
  latency_reset_a :
  assert property (@(posedge clk_i) rst_ni && !dp_rst_ni |-> !pcs_valid_i)
  else $error("latency check: a PCS word left during the datapath reset");

  latency_port_reset_a :
  assert property (@(posedge clk_i) !rst_ni |=> !pcs_valid_i)
  else $error("latency check: a PCS word left after an edge in the port reset");
`endif

endmodule
