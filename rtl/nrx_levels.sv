// Level and target registers with the slicer and reference tables built from them.
module nrx_levels
  import nrx_pkg::*;
  import nrx_preset_pkg::*;
#(
    parameter nrx_cfg_t CFG = NRX_CFG_LR
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  nrx_levels_ctrl_t apb_i,
    input  nrx_levels_ctrl_t adapt_i,
    input  nrx_preset_cmd_t  preset_i,
    output nrx_level_table_t table_o,
    output nrx_levels_stat_t stat_o
);

  localparam int unsigned Levels = NRX_LEVELS;
  localparam int unsigned Thresholds = NRX_LEVELS - 1;
  localparam int unsigned ProductW = NRX_LVL_W + NRX_A_W;
  localparam int unsigned ScaledW = NRX_LVL_W + NRX_A_W - NRX_A_FRAC;  // a.L(h) reaches +256
  localparam logic signed [ProductW-1:0] Half = ProductW'(1) <<< (NRX_A_FRAC - 1);

  typedef logic [Levels-1:0][NRX_LVL_W-1:0] level_set_t;
  typedef logic [Thresholds-1:0][NRX_LVL_W-1:0] threshold_set_t;
  typedef logic [Levels-1:0][ScaledW-1:0] scaled_set_t;

  localparam level_set_t ResetLevels = {
    NRX_LVL_W'(3 * NRX_SPACING / 2),
    NRX_LVL_W'(NRX_SPACING / 2),
    -NRX_LVL_W'(NRX_SPACING / 2),
    -NRX_LVL_W'(3 * NRX_SPACING / 2)
  };

  // TABLE ARITHMETIC
  function automatic threshold_set_t thresholds_of(level_set_t level);
    threshold_set_t threshold;
    for (int m = 0; m < Thresholds; m++) begin
      logic signed [NRX_LVL_W:0] pair;
      pair = $signed(level[m]) + $signed(level[m+1]);
      threshold[m] = NRX_LVL_W'(pair >>> 1);
    end
    return threshold;
  endfunction

  function automatic scaled_set_t scaled_of(level_set_t level, nrx_target_t target);
    scaled_set_t scaled;
    for (int h = 0; h < Levels; h++) begin
      logic signed [ProductW-1:0] product;
      product   = $signed(target) * $signed(level[h]);
      product   = product + Half;
      scaled[h] = ScaledW'(product >>> NRX_A_FRAC);
    end
    return scaled;
  endfunction

  function automatic nrx_level_table_t table_of(level_set_t level, nrx_target_t target,
                                                threshold_set_t threshold, scaled_set_t scaled);
    nrx_level_table_t result;
    result.level = level;
    result.target = target;
    result.threshold = threshold;
    for (int h = 0; h < Levels; h++) begin
      for (int m = 0; m < Thresholds; m++) begin
        result.spec_threshold[h][m] = NRX_THR_W'($signed(threshold[m])) + $signed(scaled[h]);
      end
      for (int j = 0; j < Levels; j++) begin
        result.reference[h][j] = NRX_THR_W'($signed(level[j])) + $signed(scaled[h]);
      end
    end
    return result;
  endfunction

  localparam threshold_set_t ResetThresholds = thresholds_of(ResetLevels);
  localparam nrx_target_t ResetTarget = nrx_preset_target(CFG, 0);
  localparam scaled_set_t ResetScaled = scaled_of(ResetLevels, ResetTarget);
  localparam nrx_level_table_t ResetTable = table_of(
      ResetLevels, ResetTarget, ResetThresholds, ResetScaled
  );

  // PRESET TARGET
  // The main cursor of a load is the FFE's alone.
  nrx_target_t preset_target;
  logic        unused_main;

  assign unused_main = ^preset_i.main;

  always_comb begin
    preset_target = '0;
    for (int unsigned p = 0; p < NRX_PRESETS; p++) begin
      if (preset_i.index == NRX_PRESET_W'(p)) begin
        preset_target = nrx_preset_target(CFG, p);
      end
    end
  end

  // REGISTERS (EDGE S)
  // A field written by both sources on one edge takes the adaptation value,
  // and a preset load takes the grid levels and the target over both.
  level_set_t  level_q;
  nrx_target_t target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q  <= ResetLevels;
      target_q <= ResetTarget;
    end else begin
      for (int i = 0; i < Levels; i++) begin
        if (preset_i.load) begin
          level_q[i] <= ResetLevels[i];
        end else if (adapt_i.level_write[i]) begin
          level_q[i] <= adapt_i.level_value[i];
        end else if (apb_i.level_write[i]) begin
          level_q[i] <= apb_i.level_value[i];
        end
      end
      if (preset_i.load) begin
        target_q <= preset_target;
      end else if (adapt_i.target_write) begin
        target_q <= adapt_i.target_value;
      end else if (apb_i.target_write) begin
        target_q <= apb_i.target_value;
      end
    end
  end

  // SNAPSHOT, PRODUCTS AND THRESHOLDS (EDGE S+1)
  level_set_t     snap_level_q;
  nrx_target_t    snap_target_q;
  threshold_set_t snap_threshold_q;
  scaled_set_t    snap_scaled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_level_q     <= ResetLevels;
      snap_target_q    <= ResetTarget;
      snap_threshold_q <= ResetThresholds;
      snap_scaled_q    <= ResetScaled;
    end else begin
      snap_level_q     <= level_q;
      snap_target_q    <= target_q;
      snap_threshold_q <= thresholds_of(level_q);
      snap_scaled_q    <= scaled_of(level_q, target_q);
    end
  end

  // TABLE (EDGE S+2)
  nrx_level_table_t table_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= ResetTable;
    end else begin
      table_q <= table_of(snap_level_q, snap_target_q, snap_threshold_q, snap_scaled_q);
    end
  end

  assign table_o = table_q;

  // STATUS
  nrx_levels_stat_t stat;

  always_comb begin
    stat.level     = level_q;
    stat.target    = target_q;
    stat.threshold = table_q.threshold;
  end

  assign stat_o = stat;

  // ASSERTIONS
`ifndef SYNTHESIS
  snapshot_follows_registers_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 snap_level_q == $past(
      level_q
  ) && snap_target_q == $past(
      target_q
  ))
  else $error("nrx_levels: snapshot is not one edge behind the registers");

  table_from_one_snapshot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##2 table_q.level == $past(
      level_q, 2
  ) && table_q.target == $past(
      target_q, 2
  ))
  else $error("nrx_levels: table is not built from the registers of two edges before");

  preset_loads_target_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) preset_i.load |=> target_q == $past(
      preset_target
  ))
  else $error("nrx_levels: preset load did not set the target");

  table_consistent_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_q == table_of(
      table_q.level,
      table_q.target,
      thresholds_of(
          table_q.level
      ),
      scaled_of(
          table_q.level, table_q.target)
  ))
  else $error("nrx_levels: table fields come from different snapshots");
`endif

endmodule
