// Reference slicer at a programmable offset and its disagreement count.
module nrx_mon_eye
  import nrx_pkg::*;
#(
    parameter int unsigned PAR = 128
) (
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    input  logic                                                           dp_rst_ni,
    input  logic        [   NRX_LEVELS-1:0][NRX_LEVELS-2:0][NRX_THR_W-1:0] spec_threshold_i,
    input  logic signed [              7:0]                                offset_i,
    input  logic                                                           valid_i,
    input  logic        [          PAR-1:0][   NRX_Y_W-1:0]                y_i,
    input  logic        [          PAR-1:0][ NRX_SYM_W-1:0]                symbol_i,
    input  logic        [          PAR-1:0][ NRX_SYM_W-1:0]                previous_i,
    output logic        [$clog2(PAR+1)-1:0]                                count_o
);

  localparam int unsigned CountW = $clog2(PAR + 1);

  typedef logic signed [NRX_THR_W:0] threshold_t;

  // OFFSET THRESHOLDS
  // Registered one edge ahead of the slices, with the table of the same word.
  threshold_t [NRX_LEVELS-1:0][NRX_LEVELS-2:0] moved_q;

  always_ff @(posedge clk_i) begin
    for (int h = 0; h < NRX_LEVELS; h++) begin
      for (int m = 0; m < NRX_LEVELS - 1; m++) begin
        moved_q[h][m] <= threshold_t'($signed(spec_threshold_i[h][m])) + threshold_t'(offset_i);
      end
    end
  end

  // REFERENCE SLICES
  logic [PAR-1:0] disagree_q;
  logic           valid_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < PAR; k++) begin
      logic [NRX_SYM_W-1:0] reference;
      reference = '0;
      for (int m = 0; m < NRX_LEVELS - 1; m++) begin
        if (threshold_t'($signed(y_i[k])) > moved_q[previous_i[k]][m]) begin
          reference = reference + 1'b1;
        end
      end
      disagree_q[k] <= (reference != symbol_i[k]);
    end
  end

  // COUNT
  logic [CountW-1:0] count_q;

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      valid_q <= 1'b0;
      count_q <= '0;
    end else begin
      valid_q <= valid_i;
      count_q <= valid_q ? CountW'($countones(disagree_q)) : '0;
    end
  end

  assign count_o = count_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  count_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !dp_rst_ni) count_q <= CountW'(PAR))
  else $error("nrx_mon_eye: more disagreements than slots");

`endif

endmodule
