// Precoding inverse, Gray demapping, slip delay line and PCS word register.
module nrx_demap
  import nrx_pkg::*;
#(
    parameter nrx_cfg_t CFG        = NRX_CFG_LL,
    parameter type      dec_word_t = logic,
    parameter type      pcs_word_t = logic
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  dec_word_t       dec_i,
    input  nrx_wrap_t       wrap_i,
    input  nrx_demap_ctrl_t ctrl_i,
    output pcs_word_t       pcs_o
);

  localparam int unsigned Par = CFG.par;
  localparam int unsigned SlipDelay = nrx_slip_delay(CFG);
  localparam int unsigned SlipStages = SlipDelay - 1;  // in front of the PCS register

  typedef logic [NRX_SYM_W-1:0] symbol_t;

  // CARRIED SYMBOL AND FLAG
  symbol_t last_symbol_q;
  logic    last_flag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_symbol_q <= '0;
      last_flag_q   <= 1'b0;
    end else if (dec_i.valid) begin
      last_symbol_q <= dec_i.symbol[Par-1];
      last_flag_q   <= dec_i.flag[Par-1];
    end
  end

  // PRECODING INVERSE AND GRAY MAP
  logic [2*Par-1:0] data;
  logic [  Par-1:0] flag;

  always_comb begin
    for (int m = 0; m < Par; m++) begin
      symbol_t previous;
      logic    previous_flag;
      symbol_t gray;

      previous      = (m == 0) ? last_symbol_q : dec_i.symbol[m-1];
      previous_flag = (m == 0) ? last_flag_q : dec_i.flag[m-1];
      gray          = ctrl_i.precode_en ? symbol_t'(dec_i.symbol[m] + previous) : dec_i.symbol[m];
      data[2*m+1]   = gray[1];
      data[2*m]     = gray[1] ^ gray[0];
      flag[m]       = dec_i.flag[m] | (ctrl_i.precode_en & previous_flag);
    end
  end

  // SLIP DELAY LINE
  nrx_wrap_t [SlipStages-1:0] slip_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slip_line_q <= '0;
    end else begin
      slip_line_q[0] <= wrap_i;
      for (int i = 1; i < SlipStages; i++) begin
        slip_line_q[i] <= slip_line_q[i-1];
      end
    end
  end

  // PCS WORD REGISTER
  logic [2*Par-1:0] data_q;
  logic [  Par-1:0] flag_q;
  logic             valid_q;
  logic             slip_q;
  logic             slip_repeat_q;

  always_ff @(posedge clk_i) begin
    data_q <= data;
    flag_q <= flag;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= 1'b0;
      slip_q        <= 1'b0;
      slip_repeat_q <= 1'b0;
    end else begin
      valid_q <= dec_i.valid & ctrl_i.data_mode;
      slip_q <= slip_line_q[SlipStages-1].event_valid;
      slip_repeat_q <= slip_line_q[SlipStages-1].event_valid & slip_line_q[SlipStages-1].repeat_dir;
    end
  end

  always_comb begin
    pcs_o             = '0;
    pcs_o.valid       = valid_q;
    pcs_o.data        = data_q;
    pcs_o.flag        = flag_q;
    pcs_o.slip        = slip_q;
    pcs_o.slip_repeat = slip_repeat_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) (dec_i.valid && ctrl_i.data_mode) |=> valid_q)
  else $error("nrx_demap: valid decision word lost in data mode");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(dec_i.valid && ctrl_i.data_mode) |=> !valid_q)
  else $error("nrx_demap: PCS word valid without a valid decision word in data mode");

  assert property (@(posedge clk_i) disable iff (!rst_ni) wrap_i.event_valid |-> ##SlipDelay slip_q)
  else $error("nrx_demap: wrap did not reach the PCS word after the slip delay");

  assert property (@(posedge clk_i) disable iff (!rst_ni) slip_repeat_q |-> slip_q)
  else $error("nrx_demap: slip direction without a slip");

  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_i.valid |=> (last_symbol_q == $past(
      dec_i.symbol[Par-1]
  )))
  else $error("nrx_demap: carried symbol is not the last decision");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {valid_q, slip_q, slip_repeat_q}
  ))
  else $error("nrx_demap: unknown PCS control bit");
`endif

endmodule
