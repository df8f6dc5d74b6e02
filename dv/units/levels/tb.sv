// Level table unit testbench: random level and target writes from both sources, table checked every cycle.
module tb;

  import nrx_pkg::*;
  import nrx_preset_pkg::*;

  localparam nrx_cfg_t CFG = NRX_CFG_LR;
  localparam int Cycles = 20000;
  localparam int PortResetAt = Cycles / 2;

  logic             clk = 1'b0;
  logic             rst_n;
  nrx_levels_ctrl_t apb;
  nrx_levels_ctrl_t adapt;
  nrx_preset_cmd_t  preset;
  nrx_level_table_t table_out;
  nrx_levels_stat_t stat;

  always #1 clk = !clk;

  nrx_levels #(
      .CFG(CFG)
  ) u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .apb_i   (apb),
      .adapt_i (adapt),
      .preset_i(preset),
      .table_o (table_out),
      .stat_o  (stat)
  );

  // REFERENCE
  typedef struct {
    int level[4];
    int target;
  } regs_t;

  function automatic int floor_div(int value, int divisor);
    if (value >= 0) begin
      return value / divisor;
    end
    return -((-value + divisor - 1) / divisor);
  endfunction

  function automatic regs_t reset_regs();
    regs_t regs;
    regs.level[0] = -36;
    regs.level[1] = -12;
    regs.level[2] = 12;
    regs.level[3] = 36;
    regs.target   = int'(nrx_preset_target(CFG, 0));
    return regs;
  endfunction

  int errors;
  int cycle;

  task automatic fail(string what);
    errors++;
    $error("tb levels cycle %0d: %s", cycle, what);
  endtask

  task automatic check_field(string name, logic [NRX_THR_W-1:0] got, int width, int want);
    logic [NRX_THR_W-1:0] mask;
    mask = (NRX_THR_W'(1) << width) - 1;
    if ((got & mask) !== (NRX_THR_W'(want) & mask)) begin
      fail($sformatf("%s is %0h, expected %0d", name, got & mask, want));
    end
  endtask

  task automatic check_table(regs_t regs);
    int scaled[4];
    int threshold[3];
    for (int h = 0; h < 4; h++) begin
      scaled[h] = floor_div(regs.target * regs.level[h] + 64, 128);
    end
    for (int m = 0; m < 3; m++) begin
      threshold[m] = floor_div(regs.level[m] + regs.level[m+1], 2);
    end
    for (int i = 0; i < 4; i++) begin
      check_field($sformatf("level %0d", i), NRX_THR_W'(table_out.level[i]), 8, regs.level[i]);
    end
    check_field("target", NRX_THR_W'(table_out.target), NRX_A_W, regs.target);
    for (int m = 0; m < 3; m++) begin
      check_field($sformatf("threshold %0d", m), NRX_THR_W'(table_out.threshold[m]), 8,
                  threshold[m]);
      check_field($sformatf("stat threshold %0d", m), NRX_THR_W'(stat.threshold[m]), 8,
                  threshold[m]);
    end
    for (int h = 0; h < 4; h++) begin
      for (int m = 0; m < 3; m++) begin
        check_field($sformatf("spec threshold %0d %0d", h, m), table_out.spec_threshold[h][m],
                    NRX_THR_W, threshold[m] + scaled[h]);
      end
      for (int j = 0; j < 4; j++) begin
        check_field($sformatf("reference %0d %0d", h, j), table_out.reference[h][j], NRX_THR_W,
                    regs.level[j] + scaled[h]);
      end
    end
  endtask

  function automatic logic [7:0] random_value();
    case ($urandom_range(
        5
    ))
      0: return 8'h80;
      1: return 8'h7f;
      default: return 8'($urandom);
    endcase
  endfunction

  function automatic nrx_target_t random_target();
    case ($urandom_range(
        5
    ))
      0: return nrx_target_t'(-(1 << (NRX_A_W - 1)));
      1: return nrx_target_t'((1 << (NRX_A_W - 1)) - 1);
      default: return nrx_target_t'($urandom);
    endcase
  endfunction

  // Registers after the last edge (age 0) and the two before.
  regs_t history[3];

  int writes;
  int conflicts;
  int preset_loads[NRX_PRESETS];
  int preset_over_writes;
  int back_to_back;
  int extreme_products;
  int extreme_negative;
  bit wrote_last;

  initial begin
    regs_t next;
    regs_t grid;  // the levels a preset load sets
    bit wrote;
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    apb = '0;
    adapt = '0;
    preset = '0;
    for (int a = 0; a < 3; a++) history[a] = reset_regs();

    while (cycle < Cycles) begin
      @(negedge clk);
      cycle++;

      // CHECK
      check_table(history[2]);
      for (int i = 0; i < 4; i++) begin
        check_field($sformatf("stat level %0d", i), NRX_THR_W'(stat.level[i]), 8,
                    history[0].level[i]);
      end
      check_field("stat target", NRX_THR_W'(stat.target), NRX_A_W, history[0].target);

      // DRIVE
      rst_n = !((cycle < 3) || (cycle >= PortResetAt && cycle < PortResetAt + 3));
      apb   = '0;
      adapt = '0;
      if ($urandom_range(3) == 0) begin
        apb.level_write  = 4'($urandom);
        apb.target_write = ($urandom_range(1) == 0);
      end
      if ($urandom_range(3) == 0) begin
        adapt.level_write  = 4'($urandom);
        adapt.target_write = ($urandom_range(1) == 0);
      end
      for (int i = 0; i < 4; i++) begin
        apb.level_value[i]   = random_value();
        adapt.level_value[i] = random_value();
      end
      apb.target_value = random_target();
      adapt.target_value = random_target();
      preset.load = ($urandom_range(19) == 0);
      preset.index = NRX_PRESET_W'($urandom);
      preset.main = nrx_coef_t'($urandom);

      // MODEL EDGE
      next = history[0];
      wrote = 1'b0;
      if (!rst_n) begin
        next = reset_regs();
      end else begin
        for (int i = 0; i < 4; i++) begin
          if (adapt.level_write[i]) begin
            next.level[i] = int'($signed(adapt.level_value[i]));
            if (apb.level_write[i]) conflicts++;
          end else if (apb.level_write[i]) begin
            next.level[i] = int'($signed(apb.level_value[i]));
          end
        end
        if (adapt.target_write) begin
          next.target = int'($signed(adapt.target_value));
          if (apb.target_write) conflicts++;
        end else if (apb.target_write) begin
          next.target = int'($signed(apb.target_value));
        end
        // a preset load takes the grid levels and the target over both sources
        if (preset.load) begin
          grid = reset_regs();
          next.level = grid.level;
          next.target = int'($signed(nrx_preset_target(CFG, int'(preset.index))));
          preset_loads[preset.index]++;
          if (apb.target_write || adapt.target_write) preset_over_writes++;
        end
        wrote = (apb.level_write != 0) || apb.target_write || (adapt.level_write != 0) ||
            adapt.target_write;
      end
      if (wrote) writes++;
      if (wrote && wrote_last) back_to_back++;
      wrote_last = wrote;
      for (int h = 0; h < 4; h++) begin
        if (next.target * next.level[h] == 32768) extreme_products++;
        if (next.target * next.level[h] == -32640) extreme_negative++;
      end
      if (!rst_n) begin
        // the whole pipeline resets to the table of the reset values
        history[2] = next;
        history[1] = next;
      end else begin
        history[2] = history[1];
        history[1] = history[0];
      end
      history[0] = next;
    end

    if (writes < Cycles / 4) fail("too few writes");
    if (conflicts == 0) fail("no same-edge write from both sources");
    if (back_to_back == 0) fail("no writes on consecutive edges");
    for (int p = 0; p < NRX_PRESETS; p++) begin
      if (preset_loads[p] == 0) fail($sformatf("preset %0d never loaded", p));
    end
    if (preset_over_writes == 0) fail("no preset load on the edge of a target write");
    if (extreme_products == 0) fail("a.L(h) never reached +256");
    if (extreme_negative == 0) fail("a.L(h) never reached -255");
    $display(
        "tb levels: %0d cycles, %0d writes, %0d same-field conflicts, %0d back to back, %0d errors",
        cycle, writes, conflicts, back_to_back, errors);
    if (errors != 0) begin
      $error("tb levels: FAILED");
    end else begin
      $display("tb levels: PASSED");
    end
    $finish;
  end

endmodule
