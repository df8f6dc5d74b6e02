// One-read one-write RAM with write-to-read forwarding, in flops or a register-file macro.
module nrx_ram_1r1w #(
    parameter int unsigned WIDTH = 24,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     clk_i,
    input  logic                     write_i,
    input  logic [$clog2(DEPTH)-1:0] write_addr_i,
    input  logic [        WIDTH-1:0] write_data_i,
    input  logic                     read_i,
    input  logic [$clog2(DEPTH)-1:0] read_addr_i,
    output logic [        WIDTH-1:0] read_data_o
);

  localparam int unsigned FlopBits = 4096;
  localparam bit UseMacro = (WIDTH * DEPTH > FlopBits);

  // Register-file macro of the PDK: 128 words of 64 bits, bit-masked writes
  localparam int unsigned MacroWords = 128;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroAddrW = $clog2(MacroWords);

  // Entries packed in one macro word, a power of two so the address splits
  function automatic int unsigned packing();
    int unsigned lanes;
    lanes = 1;
    while (2 * lanes * WIDTH <= MacroWidth) lanes = 2 * lanes;
    return lanes;
  endfunction

  localparam int unsigned Lanes = packing();
  localparam int unsigned LaneW = (Lanes > 1) ? $clog2(Lanes) : 1;
  localparam int unsigned Rows = (DEPTH + Lanes - 1) / Lanes;

  // FORWARDING
  // A read of the address written on the same edge returns the new data,
  // whatever the storage does on that edge.
  logic             forward_q;
  logic [WIDTH-1:0] forward_data_q;
  logic [WIDTH-1:0] stored_data;

  always_ff @(posedge clk_i) begin
    forward_q <= write_i && read_i && (write_addr_i == read_addr_i);
    if (write_i) begin
      forward_data_q <= write_data_i;
    end
  end

  assign read_data_o = forward_q ? forward_data_q : stored_data;

  // STORAGE
  if (!UseMacro) begin : g_flops
    logic [WIDTH-1:0] memory_q   [DEPTH];
    logic [WIDTH-1:0] read_data_q;

    always_ff @(posedge clk_i) begin
      if (write_i) begin
        memory_q[write_addr_i] <= write_data_i;
      end
      if (read_i) begin
        read_data_q <= memory_q[read_addr_i];
      end
    end

    assign stored_data = read_data_q;

  end else begin : g_macro
    logic [MacroAddrW-1:0] write_row;
    logic [MacroAddrW-1:0] read_row;
    logic [     LaneW-1:0] write_lane;
    logic [     LaneW-1:0] read_lane_q;
    logic [MacroWidth-1:0] write_mask;
    logic [MacroWidth-1:0] write_word;
    logic [MacroWidth-1:0] read_word;

    if (Lanes > 1) begin : g_lanes
      logic [LaneW-1:0] read_lane;

      assign write_row  = MacroAddrW'(write_addr_i >> LaneW);
      assign read_row   = MacroAddrW'(read_addr_i >> LaneW);
      assign write_lane = write_addr_i[LaneW-1:0];
      assign read_lane  = read_addr_i[LaneW-1:0];

      always_ff @(posedge clk_i) begin
        if (read_i) begin
          read_lane_q <= read_lane;
        end
      end
    end else begin : g_one_lane
      assign write_row   = MacroAddrW'(write_addr_i);
      assign read_row    = MacroAddrW'(read_addr_i);
      assign write_lane  = '0;
      assign read_lane_q = '0;
    end

    always_comb begin
      write_mask = '0;
      write_word = '0;
      for (int l = 0; l < Lanes; l++) begin
        write_word[l*WIDTH+:WIDTH] = write_data_i;
        if (LaneW'(l) == write_lane) begin
          write_mask[l*WIDTH+:WIDTH] = '1;
        end
      end
    end

    fakeregfile_128x64 u_macro (
        .rdata_out(read_word),
        .wdata_in (write_word),
        .raddr_in (read_row),
        .waddr_in (write_row),
        .wmask_in (write_mask),
        .wen_in   (write_i),
        .ren_in   (read_i),
        .wclk     (clk_i),
        .rclk     (clk_i)
    );

    always_comb begin
      stored_data = read_word[WIDTH-1:0];
      for (int l = 1; l < Lanes; l++) begin
        if (LaneW'(l) == read_lane_q) begin
          stored_data = read_word[l*WIDTH+:WIDTH];
        end
      end
    end

    // The rows that the packing leaves unused, and the top bits of every word
    // beyond the last lane, are never read.
    logic unused_read;
    assign unused_read = ^read_word;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    if (UseMacro) begin
      assert (WIDTH <= MacroWidth && Rows <= MacroWords)
      else $error("nrx_ram_1r1w: %0d x %0d bits fit no register-file macro", DEPTH, WIDTH);
    end
  end

  write_address_in_range_a :
  assert property (@(posedge clk_i) write_i |-> 32'(write_addr_i) < DEPTH)
  else $error("nrx_ram_1r1w: write address beyond the depth");

  read_address_in_range_a :
  assert property (@(posedge clk_i) read_i |-> 32'(read_addr_i) < DEPTH)
  else $error("nrx_ram_1r1w: read address beyond the depth");

  ports_known_a :
  assert property (@(posedge clk_i) !$isunknown({write_i, read_i}))
  else $error("nrx_ram_1r1w: unknown port strobe");
`endif

endmodule
