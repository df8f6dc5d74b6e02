// Per-level histograms of y for one slot a word, kept in a RAM.
module nrx_mon_hist
  import nrx_pkg::*;
#(
    parameter int unsigned PAR = 128
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            dp_rst_ni,
    input  logic                                            valid_i,
    input  logic [                  PAR-1:0][  NRX_Y_W-1:0] y_i,
    input  logic [                  PAR-1:0][NRX_SYM_W-1:0] symbol_i,
    input  logic                                            enable_i,
    input  logic [                      6:0]                slot_i,
    input  logic                                            clear_i,
    input  logic                                            read_i,
    input  logic [$clog2(NRX_HIST_BINS)-1:0]                read_addr_i,
    output logic [           NRX_HIST_W-1:0]                read_data_o,
    output logic                                            busy_o
);

  localparam int unsigned AddrW = $clog2(NRX_HIST_BINS);
  localparam int unsigned SlotW = $clog2(PAR);
  localparam int unsigned BinW = AddrW - NRX_SYM_W;

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [NRX_HIST_W-1:0] bin_t;

  // SAMPLE
  // Bin (y + 128) >> 2 is y's top six bits with the sign inverted.
  logic                  sample_valid_q;
  addr_t                 sample_addr_q;
  logic  [    SlotW-1:0] slot;
  logic  [  NRX_Y_W-1:0] sample_y;
  logic  [NRX_SYM_W-1:0] sample_symbol;

  assign slot = slot_i[SlotW-1:0];

  // Below P = 128 the upper bits of the slot field select nothing
  if (SlotW < 7) begin : g_slot_unused
    logic unused_slot;
    assign unused_slot = ^slot_i[6:SlotW];
  end
  assign sample_y      = y_i[slot];
  assign sample_symbol = symbol_i[slot];

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      sample_valid_q <= 1'b0;
    end else begin
      sample_valid_q <= valid_i && enable_i;
    end
  end

  always_ff @(posedge clk_i) begin
    sample_addr_q <= {sample_symbol, ~sample_y[NRX_Y_W-1], sample_y[NRX_Y_W-2-:BinW-1]};
  end

  // CLEAR
  logic  clearing_q;
  addr_t clear_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clearing_q   <= 1'b1;
      clear_addr_q <= '0;
    end else if (clear_i) begin
      clearing_q   <= 1'b1;
      clear_addr_q <= '0;
    end else if (clearing_q) begin
      clearing_q   <= (clear_addr_q != '1);
      clear_addr_q <= clear_addr_q + 1'b1;
    end
  end

  // READ, MODIFY, WRITE
  // APB owns the read port on its edge, and the sample that would have read
  // then is dropped.
  logic  update_q;
  addr_t update_addr_q;
  logic  read_zero_q;
  logic  ram_read;
  addr_t ram_read_addr;
  logic  ram_write;
  addr_t ram_write_addr;
  bin_t  ram_write_data;
  bin_t  ram_read_data;

  assign ram_read      = read_i || sample_valid_q;
  assign ram_read_addr = read_i ? read_addr_i : sample_addr_q;

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      update_q <= 1'b0;
    end else begin
      update_q <= sample_valid_q && !read_i;
    end
  end

  always_ff @(posedge clk_i) begin
    update_addr_q <= sample_addr_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_zero_q <= 1'b1;
    end else begin
      read_zero_q <= clearing_q;
    end
  end

  always_comb begin
    ram_write      = clearing_q || update_q;
    ram_write_addr = clearing_q ? clear_addr_q : update_addr_q;
    ram_write_data = '0;
    if (!clearing_q) begin
      ram_write_data = (ram_read_data == '1) ? ram_read_data : ram_read_data + 1'b1;
    end
  end

  nrx_ram_1r1w #(
      .WIDTH(NRX_HIST_W),
      .DEPTH(NRX_HIST_BINS)
  ) u_ram (
      .clk_i       (clk_i),
      .write_i     (ram_write),
      .write_addr_i(ram_write_addr),
      .write_data_i(ram_write_data),
      .read_i      (ram_read),
      .read_addr_i (ram_read_addr),
      .read_data_o (ram_read_data)
  );

  assign read_data_o = read_zero_q ? '0 : ram_read_data;
  assign busy_o      = clearing_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (NRX_HIST_BINS == (1 << (NRX_SYM_W + 6)))
    else $error("nrx_mon_hist: the bin address must be the level and six bits of y");
  end

  clear_length_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> clearing_q [* NRX_HIST_BINS])
  else $error("nrx_mon_hist: clear shorter than the RAM");

  update_after_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !dp_rst_ni) update_q |-> $past(
      ram_read
  ) && $past(
      !read_i
  ))
  else $error("nrx_mon_hist: bin written without its own read");

  bin_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_q && !clearing_q |-> !$isunknown(
      ram_read_data
  ))
  else $error("nrx_mon_hist: unknown bin count read for an update");
`endif

endmodule
