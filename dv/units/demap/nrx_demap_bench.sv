// Stimulus and checks for one demap configuration, with its own precoder.
`include "nrx_typedef.svh"

module nrx_demap_bench
  import nrx_pkg::*;
#(
    parameter nrx_cfg_t    CFG   = NRX_CFG_LL_P8,
    parameter int unsigned WORDS = 2000
) (
    input  logic clk_i,
    input  logic start_i,
    output logic done_o,
    output int   errors_o,
    output int   checked_o,
    output int   slips_o
);

  localparam int unsigned Par = CFG.par;
  localparam int unsigned SlipDelay = 1 + CFG.afe_delay + nrx_latency(CFG);

  `NRX_TYPEDEF_ALL(CFG)

  typedef logic [1:0] symbol_t;

  // DESIGN
  logic            rst_n;
  nrx_dec_word_t   dec;
  nrx_wrap_t       wrap;
  nrx_demap_ctrl_t ctrl;
  nrx_pcs_word_t   pcs;

  nrx_demap #(
      .CFG       (CFG),
      .dec_word_t(nrx_dec_word_t),
      .pcs_word_t(nrx_pcs_word_t)
  ) u_dut (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .dec_i (dec),
      .wrap_i(wrap),
      .ctrl_i(ctrl),
      .pcs_o (pcs)
  );

  // INDEPENDENT PRECODER AND GRAY TABLE
  // The transmitter sends p(k) = (g(k) - p(k-1)) mod 4, and the link is
  // assumed error free, so the decisions are p.
  function automatic logic [1:0] gray_bits(symbol_t value);
    case (value)
      2'd0: return 2'b00;
      2'd1: return 2'b01;
      2'd2: return 2'b11;
      default: return 2'b10;
    endcase
  endfunction

  typedef struct {
    logic             valid;
    logic [2*Par-1:0] data;
    logic [Par-1:0]   flag;
  } expected_t;

  symbol_t   last_sent;
  logic      last_flag;
  expected_t expected_word  [int];
  logic      expected_slip  [int];
  logic      expected_repeat[int];
  int        cycle;
  int        errors;
  int        checked;
  int        slips;

  assign errors_o  = errors;
  assign checked_o = checked;
  assign slips_o   = slips;

  task automatic check(int now);
    logic slip;
    logic repeat_dir;

    slip       = expected_slip.exists(now) ? expected_slip[now] : 1'b0;
    repeat_dir = expected_repeat.exists(now) ? expected_repeat[now] : 1'b0;
    if (pcs.slip !== slip || pcs.slip_repeat !== repeat_dir) begin
      errors++;
      $error("P=%0d D=%0d N=%0d cycle %0d: slip %b/%b, expected %b/%b", Par, CFG.afe_delay,
             nrx_latency(CFG), now, pcs.slip, pcs.slip_repeat, slip, repeat_dir);
    end
    if (pcs.slip === 1'b1) slips++;
    if (expected_word.exists(now)) begin
      if (pcs.valid !== expected_word[now].valid) begin
        errors++;
        $error("P=%0d cycle %0d: valid %b, expected %b", Par, now, pcs.valid,
               expected_word[now].valid);
      end else if (expected_word[now].valid) begin
        checked++;
        if (pcs.data !== expected_word[now].data || pcs.flag !== expected_word[now].flag) begin
          errors++;
          $error("P=%0d cycle %0d: data %h flag %h, expected %h %h", Par, now, pcs.data, pcs.flag,
                 expected_word[now].data, expected_word[now].flag);
        end
      end
      expected_word.delete(now);
    end
  endtask

  // One cycle: check what the edge before registered, then drive the next inputs.
  task automatic step(logic valid, logic data_mode, logic precode, logic wrap_event,
                      logic wrap_repeat);
    expected_t expected;
    symbol_t   gray;
    logic      flag;

    @(negedge clk_i);
    cycle++;
    check(cycle);

    ctrl.data_mode   = data_mode;
    ctrl.precode_en  = precode;
    wrap.event_valid = wrap_event;
    wrap.repeat_dir  = wrap_repeat;
    if (wrap_event) begin
      expected_slip[cycle+SlipDelay]   = 1'b1;
      expected_repeat[cycle+SlipDelay] = wrap_repeat;
    end

    dec.valid = valid;
    expected.valid = valid && data_mode;
    for (int m = 0; m < Par; m++) begin
      gray = symbol_t'($urandom);
      flag = ($urandom_range(0, 3) == 0);
      dec.symbol[m] = precode ? symbol_t'(gray - last_sent) : gray;
      dec.flag[m] = flag;
      expected.data[2*m+:2] = gray_bits(gray);
      expected.flag[m] = precode ? (flag | last_flag) : flag;
      if (valid) begin
        last_sent = dec.symbol[m];
        last_flag = flag;
      end
    end
    expected_word[cycle+1] = expected;
  endtask

  // Datapath reset under traffic: in-flight words and slips are dropped.
  task automatic reset_pulse();
    @(negedge clk_i);
    cycle++;
    check(cycle);
    rst_n = 1'b0;
    expected_word.delete();
    expected_slip.delete();
    expected_repeat.delete();
    last_sent = '0;
    last_flag = 1'b0;
    dec.valid = 1'b0;
    wrap = '0;
    repeat (2) begin
      @(negedge clk_i);
      cycle++;
      if (pcs.valid !== 1'b0 || pcs.slip !== 1'b0) begin
        errors++;
        $error("P=%0d: PCS valid or slip set in reset", Par);
      end
    end
    rst_n = 1'b1;
  endtask

  initial begin
    logic data_mode;
    logic precode;

    errors = 0;
    checked = 0;
    slips = 0;
    cycle = 0;
    done_o = 1'b0;
    rst_n = 1'b0;
    dec = '0;
    wrap = '0;
    ctrl = '0;
    last_sent = '0;
    last_flag = 1'b0;
    wait (start_i);
    @(negedge clk_i);
    rst_n = 1'b1;

    data_mode = 1'b0;
    precode = 1'b0;
    for (int i = 0; i < WORDS; i++) begin
      if ($urandom_range(0, 49) == 0) data_mode = !data_mode;
      if ($urandom_range(0, 29) == 0) precode = !precode;
      if (i == 40) data_mode = 1'b1;
      if (i == WORDS / 2) begin
        // Wraps in flight when the reset asserts must not reach the PCS.
        step(1'b1, data_mode, precode, 1'b1, 1'b1);
        step(1'b1, data_mode, precode, 1'b1, 1'b0);
        reset_pulse();
      end
      step($urandom_range(0, 7) != 0, data_mode, precode, $urandom_range(0, 19) == 0, 1'($urandom));
    end
    repeat (SlipDelay + 2) step(1'b0, data_mode, precode, 1'b0, 1'b0);
    done_o = 1'b1;
  end

endmodule
