// Parallel feed-forward equalizer with an active and a shadow coefficient bank.
module nrx_ffe
  import nrx_pkg::*;
  import nrx_preset_pkg::*;
#(
    parameter nrx_cfg_t CFG      = NRX_CFG_LR,
    parameter type      x_word_t = logic,
    parameter type      y_word_t = logic
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            dp_rst_ni,
    input  x_word_t         x_i,
    output y_word_t         y_o,
    input  nrx_bank_req_t   bank_apb_i,
    input  nrx_bank_req_t   bank_adapt_i,
    input  logic            adapt_owns_i,
    input  nrx_preset_cmd_t preset_i,
    output nrx_ffe_stat_t   stat_o
);

  localparam int unsigned Par = CFG.par;
  localparam int unsigned Taps = CFG.taps;
  localparam int unsigned Pre = CFG.pre_taps;
  localparam int unsigned Post = nrx_post_taps(CFG);
  localparam int unsigned TapW = $clog2(NRX_MAX_TAPS);

  typedef logic [Taps-1:0][NRX_COEF_W-1:0] bank_t;

  function automatic bank_t preset_bank(int unsigned preset);
    bank_t bank;
    for (int unsigned t = 0; t < Taps; t++) begin
      bank[t] = nrx_preset_tap(CFG, preset, t);
    end
    return bank;
  endfunction

  localparam bank_t ResetBank = preset_bank(0);

  // WRITE SELECTION
  // The owner alone writes the shadow bank. Swaps are not owned and merge.
  // The registers judged an APB write by the ownership one edge before it
  // arrives here, so the same one-edge-old ownership decides it, and the
  // adaptation needs ownership on both edges. At most one source writes.
  logic                  owned_q;
  logic                  write_en;
  logic [      TapW-1:0] write_tap;
  logic [NRX_COEF_W-1:0] write_value;
  logic                  swap;
  logic                  apb_write_ok;
  logic                  adapt_write_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= 1'b0;
    end else begin
      owned_q <= adapt_owns_i;
    end
  end

  assign apb_write_ok = bank_apb_i.write && !owned_q && (bank_apb_i.tap < TapW'(Taps));
  assign adapt_write_ok = bank_adapt_i.write && adapt_owns_i && owned_q &&
      (bank_adapt_i.tap < TapW'(Taps));

  assign write_en = apb_write_ok || adapt_write_ok;
  assign write_tap = owned_q ? bank_adapt_i.tap : bank_apb_i.tap;
  assign write_value = owned_q ? bank_adapt_i.value : bank_apb_i.value;
  assign swap = bank_apb_i.swap || bank_adapt_i.swap;

  // BANKS
  // A preset load sets both banks at one edge and overrides a write or a swap
  // of the same edge.
  bank_t shadow_d;
  bank_t shadow_q;
  bank_t active_q;
  bank_t preset_taps;
  logic  swapped_q;

  always_comb begin
    preset_taps = '0;
    for (int unsigned p = 0; p < NRX_PRESETS; p++) begin
      if (preset_i.index == NRX_PRESET_W'(p)) begin
        preset_taps = preset_bank(p);
      end
    end
  end

  always_comb begin
    shadow_d = shadow_q;
    if (preset_i.load) begin
      shadow_d = preset_taps;
    end else if (write_en) begin
      shadow_d[write_tap] = write_value;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q  <= ResetBank;
      active_q  <= ResetBank;
      swapped_q <= 1'b0;
    end else begin
      shadow_q  <= shadow_d;
      swapped_q <= swap || preset_i.load;
      if (swap || preset_i.load) begin
        active_q <= shadow_d;
      end
    end
  end

  // SAMPLE COPIES (EDGE 3)
  // Each group of CopySlots slots reads a copy of its own, so a sample register
  // and the radix-4 selects that synthesis forms from it load the products of
  // CopySlots slots at most. The copies are kept because synthesis otherwise
  // joins equal registers and leaves the shared selects too slow.
  localparam int unsigned CopySlots = 2;
  localparam int unsigned Copies = (Par + CopySlots - 1) / CopySlots;
  localparam int unsigned Stored = Post + Par;

  logic [  Post-1:0][NRX_X_W-1:0] tail_q;
  logic [  Post-1:0][NRX_X_W-1:0] history;
  logic [Stored-1:0][NRX_X_W-1:0] stored_d;  // history, then word n
  logic [   Pre-1:0][NRX_X_W-1:0] ahead;
  logic                           word_valid_q;

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      word_valid_q <= 1'b0;
    end else begin
      word_valid_q <= x_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    tail_q <= x_i.sample[Par-Post+:Post];
  end

  // An invalid word reads as zeros to its neighbours, so its tail is not kept.
  assign history = word_valid_q ? tail_q : '0;
  assign stored_d = {x_i.sample, history};

  // LOOK-AHEAD (EDGE 4)
  // The next word is read straight from the input register. Its valid zeroes
  // the coefficients of the taps that read it rather than its samples, which
  // gives the same products and keeps the gate off the samples' wide load.
  assign ahead = x_i.sample[Pre-1:0];

  logic [Par-1:0][Taps-1:0][NRX_X_W-1:0] slot_window;  // window of slot k

  for (genvar c = 0; c < Copies; c++) begin : g_copy
    localparam int unsigned First = c * CopySlots;
    localparam int unsigned Slots = (Par - First < CopySlots) ? Par - First : CopySlots;
    localparam int unsigned Reach = Slots + Taps - 1;
    localparam int unsigned Kept = (First + Reach < Stored) ? Reach : Stored - First;

    (* keep *)logic [ Kept-1:0][NRX_X_W-1:0] sample_q;
    logic [Reach-1:0][NRX_X_W-1:0] reach;

    always_ff @(posedge clk_i) begin
      sample_q <= stored_d[First+:Kept];
    end

    for (genvar i = 0; i < Reach; i++) begin : g_reach
      if (i < Kept) begin : g_stored
        assign reach[i] = sample_q[i];
      end else begin : g_ahead
        assign reach[i] = ahead[First+i-Stored];
      end
    end

    for (genvar j = 0; j < Slots; j++) begin : g_window
      assign slot_window[First+j] = reach[j+:Taps];
    end
  end

  // VALID PIPELINE
  logic product_valid_q;
  logic y_valid_q;

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      product_valid_q <= 1'b0;
      y_valid_q       <= 1'b0;
    end else begin
      product_valid_q <= word_valid_q;
      y_valid_q       <= product_valid_q;
    end
  end

  // SLOTS (EDGES 4 AND 5)
  logic [Par-1:0][NRX_Y_W-1:0] y_sample;

  for (genvar k = 0; k < Par; k++) begin : g_slot
    bank_t coef;

    // tap t reads x(k + pre - t), which lies in the next word from P on
    always_comb begin
      coef = active_q;
      for (int t = 0; t < Taps; t++) begin
        if ((k + int'(Pre) - t >= int'(Par)) && !x_i.valid) begin
          coef[t] = '0;
        end
      end
    end

    nrx_ffe_slot #(
        .CFG(CFG)
    ) u_slot (
        .clk_i   (clk_i),
        .window_i(slot_window[k]),
        .coef_i  (coef),
        .y_o     (y_sample[k])
    );
  end

  assign y_o.valid  = y_valid_q;
  assign y_o.sample = y_sample;

  // STATUS
  nrx_ffe_stat_t stat;

  always_comb begin
    stat = '0;
    for (int t = 0; t < Taps; t++) begin
      stat.shadow[t] = shadow_q[t];
      stat.active[t] = active_q[t];
    end
    stat.swapped = swapped_q;
  end

  assign stat_o = stat;

  // ASSERTIONS
`ifndef SYNTHESIS
  active_only_on_swap_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !swap && !preset_i.load |=> $stable(
      active_q
  ))
  else $error("nrx_ffe: active bank changed without a swap or a preset load");

  swap_loads_shadow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) swap |=> active_q == shadow_q)
  else $error("nrx_ffe: swap did not load the shadow bank");

  shadow_only_on_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !write_en && !preset_i.load |=> $stable(
      shadow_q
  ))
  else $error("nrx_ffe: shadow bank changed without an accepted write or a preset load");

  preset_loads_both_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) preset_i.load |=> active_q == preset_bank(
      int'($past(preset_i.index))
  ) && shadow_q == preset_bank(
      int'($past(preset_i.index))
  ))
  else $error("nrx_ffe: preset load did not set both banks to the preset");

  one_writer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(apb_write_ok && adapt_write_ok))
  else $error("nrx_ffe: both sources wrote the shadow bank on one edge");

  for (genvar k = 0; k < Par; k++) begin : g_sum_range
    sum_in_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !dp_rst_ni)
        product_valid_q |-> g_slot[k].u_slot.sum_in_range)
    else $error("nrx_ffe: tap sum of slot %0d outside the accumulator range", k);
  end

  valid_pipeline_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !dp_rst_ni) ##3 y_o.valid == $past(
      x_i.valid, 3
  ))
  else $error("nrx_ffe: output valid does not follow the input valid by three edges");
`endif

endmodule
