// Cover points of the test plan, bound into the sequencer, gain loop, engine and monitor.

// SEQUENCER
module nrx_seq_cover
  import nrx_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             dp_rst_ni,
    input nrx_seq_ctrl_t                    ctrl_i,
    input logic            [NRX_GROUPS-1:0] adapt_freeze_i,
    input nrx_seq_cmd_t                     cmd_o,
    input nrx_seq_state_e                   state_q,
    input nrx_seq_state_e                   state_d,
    input logic                             signal,
    input logic                             rearm_q,
    input logic                             acq_expired,
    input logic                             acquiring,
    input logic                             timeout_on,
    input logic                             restart,
    input logic                             fail,
    input nrx_seq_fail_e                    cause,
    input logic                             relock,
    input logic                             step_done,
    input logic            [          15:0] step_timer_q,
    input logic                             score_last,
    input logic                             score_on,
    input logic            [           7:0] low_d,
    input logic            [           7:0] best_score_q,
    input logic            [           1:0] score_preset
);

  // STATES
  seq_state_idle: cover property (@(posedge clk_i) rst_ni && dp_rst_ni && state_q == NRX_SEQ_IDLE);
  seq_state_detect: cover property (@(posedge clk_i) state_q == NRX_SEQ_DETECT);
  seq_state_agc: cover property (@(posedge clk_i) state_q == NRX_SEQ_AGC);
  seq_state_preset: cover property (@(posedge clk_i) state_q == NRX_SEQ_PRESET);
  seq_state_freq: cover property (@(posedge clk_i) state_q == NRX_SEQ_FREQ);
  seq_state_phase: cover property (@(posedge clk_i) state_q == NRX_SEQ_PHASE);
  seq_state_adapt: cover property (@(posedge clk_i) state_q == NRX_SEQ_ADAPT);
  seq_state_data: cover property (@(posedge clk_i) state_q == NRX_SEQ_DATA);
  seq_state_fail: cover property (@(posedge clk_i) state_q == NRX_SEQ_FAIL);

  // START-UP
  seq_data_entry: cover property (@(posedge clk_i) state_q == NRX_SEQ_ADAPT && state_d == NRX_SEQ_DATA);
  seq_disabled_hold: cover property (@(posedge clk_i) rst_ni && !ctrl_i.enable && !ctrl_i.adapt_manual && cmd_o.adapt_freeze == '1 && !cmd_o.agc_run);
  seq_disabled_manual: cover property (@(posedge clk_i) rst_ni && !ctrl_i.enable && ctrl_i.adapt_manual && cmd_o.adapt_freeze == '0 && cmd_o.agc_run);

  // PRESET SCAN
  seq_scan_ends: cover property (@(posedge clk_i) ctrl_i.enable && !restart && state_q == NRX_SEQ_PRESET && state_d == NRX_SEQ_FREQ && !ctrl_i.preset_force);
  seq_scan_forced: cover property (@(posedge clk_i) ctrl_i.enable && !restart && state_q == NRX_SEQ_PRESET && state_d == NRX_SEQ_FREQ && ctrl_i.preset_force);
  seq_scan_later_wins: cover property (@(posedge clk_i) score_last && score_preset != '0 && low_d < best_score_q);
  seq_scan_tie_keeps: cover property (@(posedge clk_i) score_last && score_preset != '0 && low_d == best_score_q);
  seq_scan_loads_best_3: cover property (@(posedge clk_i) cmd_o.preset.load && cmd_o.preset.index == 2'd3 && state_q == NRX_SEQ_FREQ);
  seq_scan_left_on_loss: cover property (@(posedge clk_i) relock && state_q == NRX_SEQ_PRESET && score_on);

  // FAILURE AND RELOCK
  seq_fail_at_limit: cover property (@(posedge clk_i) fail && cause == NRX_FAIL_LIMIT);
  seq_fail_at_step_timeout: cover property (@(posedge clk_i) fail && cause == NRX_FAIL_STEP);
  seq_fail_then_detect: cover property (@(posedge clk_i) ctrl_i.enable && !restart && state_q == NRX_SEQ_FAIL && state_d == NRX_SEQ_DETECT);
  seq_expiry_at_loss: cover property (@(posedge clk_i) ctrl_i.enable && !restart && acquiring && state_q != NRX_SEQ_DETECT && acq_expired && !signal);
  seq_signal_on_fail_edge: cover property (@(posedge clk_i) fail && signal && $past(!signal));
  seq_restart_at_expiry: cover property (@(posedge clk_i) restart && acquiring && acq_expired);
  seq_loss_at_timeout: cover property (@(posedge clk_i) ctrl_i.enable && !restart && acquiring && state_q != NRX_SEQ_DETECT && !acq_expired && !signal && timeout_on);
  seq_relock_from_data: cover property (@(posedge clk_i) relock && state_q == NRX_SEQ_DATA);

  // STEPS
  seq_frozen_groups_end_adapt: cover property (@(posedge clk_i) state_q == NRX_SEQ_ADAPT && adapt_freeze_i == '1 && step_done && step_timer_q == '0);
  seq_agc_timeout_to_presets: cover property (@(posedge clk_i) ctrl_i.enable && !restart && state_q == NRX_SEQ_AGC && state_d == NRX_SEQ_PRESET && !step_done);
  seq_phase_lock_ends_step: cover property (@(posedge clk_i) ctrl_i.enable && !restart && state_q == NRX_SEQ_PHASE && state_d == NRX_SEQ_ADAPT);
  seq_phase_timeout_searches: cover property (@(posedge clk_i) ctrl_i.enable && !restart && state_q == NRX_SEQ_PHASE && state_d == NRX_SEQ_FREQ);

endmodule

// GAIN LOOP
module nrx_agc_cover (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       dp_rst_ni,
    input logic       vga_manual,
    input logic       loop_runs,
    input logic       decide,
    input logic       over,
    input logic       persists,
    input logic       clear,
    input logic       step_up,
    input logic       step_down,
    input logic       settled_q,
    input logic       clip_hold_q,
    input logic [2:0] clean_q,
    input logic       signal_detect_q,
    input logic       amplitude_high,
    input logic       data_mode_i,
    input logic       clip_alarm
);

  agc_settled_in_loop: cover property (@(posedge clk_i) loop_runs && decide && !step_up && !step_down && !settled_q);
  agc_signal_detect: cover property (@(posedge clk_i) dp_rst_ni && signal_detect_q && !$past(signal_detect_q));
  agc_signal_lost: cover property (@(posedge clk_i) dp_rst_ni && $past(dp_rst_ni) && !signal_detect_q && $past(signal_detect_q));
  agc_step_down_clip: cover property (@(posedge clk_i) loop_runs && decide && !data_mode_i && over && persists);
  agc_step_down_clip_alone: cover property (@(posedge clk_i) loop_runs && decide && !data_mode_i && over && persists && !amplitude_high);
  agc_clip_excess_building: cover property (@(posedge clk_i) loop_runs && decide && !data_mode_i && over && !persists);
  agc_data_mode_clip_alarm: cover property (@(posedge clk_i) loop_runs && decide && data_mode_i && clip_alarm);
  agc_data_mode_clips_below_alarm: cover property (@(posedge clk_i) loop_runs && decide && data_mode_i && over && !clip_alarm);
  agc_clip_hold_blocks_step_up: cover property (@(posedge clk_i) loop_runs && decide && clip_hold_q && !over && !step_down && !step_up && !amplitude_high);
  agc_clip_hold_release: cover property (@(posedge clk_i) loop_runs && decide && clip_hold_q && !over && clear && clean_q == '1);

endmodule

// ADAPTATION ENGINE
module nrx_adapt_cover
  import nrx_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  word_valid,
    input logic [           1:0] word_group,
    input logic                  low_density_i,
    input logic [NRX_GROUPS-1:0] run,
    input logic [NRX_GROUPS-1:0] load,
    input logic [NRX_GROUPS-1:0] loaded_q,
    input logic                  burst_q,
    input nrx_bank_req_t         bank_o,
    input logic                  word_blind,
    input logic [NRX_GROUPS-1:0] gear
);

  adapt_unfreeze_load_ffe: cover property (@(posedge clk_i) load[NRX_GROUP_FFE]);
  adapt_unfreeze_load_levels: cover property (@(posedge clk_i) load[NRX_GROUP_LEVELS]);
  adapt_unfreeze_load_target: cover property (@(posedge clk_i) load[NRX_GROUP_TARGET]);
  adapt_bank_swap: cover property (@(posedge clk_i) bank_o.write && bank_o.swap);
  adapt_burst_cut: cover property (@(posedge clk_i) burst_q && !run[NRX_GROUP_FFE]);
  adapt_held_low_density: cover property (@(posedge clk_i) word_valid && low_density_i && loaded_q[word_group] && run[word_group]);
  adapt_blind_update: cover property (@(posedge clk_i) word_valid && word_blind && loaded_q[NRX_GROUP_FFE] && run[NRX_GROUP_FFE]);
  adapt_gear_update: cover property (@(posedge clk_i) word_valid && !low_density_i && gear[word_group] && loaded_q[word_group] && run[word_group]);

endmodule

// ADAPTATION SETTLE FLAGS
module nrx_adapt_settle_cover
  import nrx_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [NRX_GROUPS-1:0] run_i,
    input logic [NRX_GROUPS-1:0] settled_q
);

  adapt_settled_rises: cover property (@(posedge clk_i) settled_q[NRX_GROUP_FFE] && !$past(settled_q[NRX_GROUP_FFE]));
  adapt_settled_falls: cover property (@(posedge clk_i) rst_ni && $past(rst_ni) && run_i[NRX_GROUP_FFE] && !settled_q[NRX_GROUP_FFE] && $past(settled_q[NRX_GROUP_FFE]));

endmodule

// CLOCK-RECOVERY SEARCH
module nrx_cdr_search_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic kick_o,
    input logic locked_q
);

  cdr_search_locks: cover property (@(posedge clk_i) rst_ni && locked_q && !$past(locked_q));
  cdr_search_kick: cover property (@(posedge clk_i) rst_ni && kick_o);

endmodule

// FFE BANKS
module nrx_ffe_cover
  import nrx_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input nrx_bank_req_t bank_apb_i,
    input nrx_bank_req_t bank_adapt_i
);

  ffe_apb_swap_before_engine: cover property (@(posedge clk_i) bank_apb_i.swap ##1 bank_adapt_i.swap);
  ffe_apb_swap_with_engine: cover property (@(posedge clk_i) bank_apb_i.swap && bank_adapt_i.swap);
  ffe_apb_swap_after_engine: cover property (@(posedge clk_i) bank_adapt_i.swap ##1 bank_apb_i.swap);

endmodule

// TOP
module nrx_top_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic swapped,
    input logic relock
);

  // The swap and the relock event leave their units at different depths, so
  // the point takes them within two edges of each other.
  top_swap_at_relock: cover property (@(posedge clk_i) rst_ni && ((swapped && (relock || $past(relock) || $past(relock, 2))) || (relock && ($past(swapped) || $past(swapped, 2)))));

endmodule

// REGISTERS
module nrx_regs_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic pslverr
);

  regs_error_response: cover property (@(posedge clk_i) rst_ni && pslverr);

endmodule

// MONITOR
module nrx_mon_prbs_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic slip_i,
    input logic locked_o,
    input logic lost_o,
    input logic word_error_o
);

  mon_prbs_locks: cover property (@(posedge clk_i) rst_ni && locked_o && !$past(locked_o));
  mon_prbs_error_counted: cover property (@(posedge clk_i) locked_o && word_error_o);
  mon_prbs_slip_locked: cover property (@(posedge clk_i) locked_o && slip_i);
  mon_prbs_lost: cover property (@(posedge clk_i) rst_ni && lost_o && !$past(lost_o));

endmodule

module nrx_mon_hist_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic read_i,
    input logic sample_valid_q,
    input logic clear_i
);

  mon_hist_read_beside_sample: cover property (@(posedge clk_i) read_i && sample_valid_q);
  mon_hist_clear: cover property (@(posedge clk_i) rst_ni && clear_i);

endmodule

module nrx_ram_cover #(
    parameter int unsigned DEPTH = 256
) (
    input logic                     clk_i,
    input logic                     write_i,
    input logic                     read_i,
    input logic [$clog2(DEPTH)-1:0] write_addr_i,
    input logic [$clog2(DEPTH)-1:0] read_addr_i
);

  ram_read_meets_write: cover property (@(posedge clk_i) read_i && write_i && read_addr_i == write_addr_i);

endmodule

module nrx_mon_eye_cover (
    input logic              clk_i,
    input logic              rst_ni,
    input logic signed [7:0] offset_i,
    input logic              valid_q,
    input logic              zero_count,
    input logic              nonzero_count
);

  mon_eye_zero_at_offset_0: cover property (@(posedge clk_i) rst_ni && offset_i == 8'sd0 && zero_count);
  mon_eye_count_at_offset: cover property (@(posedge clk_i) rst_ni && offset_i != 8'sd0 && nonzero_count);

endmodule

module nrx_mon_snr_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic running_q,
    input logic done_o
);

  mon_snr_window_done: cover property (@(posedge clk_i) rst_ni && done_o && !$past(done_o));
  mon_snr_restart_running: cover property (@(posedge clk_i) start_i && running_q);

endmodule

module nrx_mon_count_cover #(
    parameter int unsigned COUNTERS = 9,
    parameter int unsigned INC_W    = 9
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic [COUNTERS-1:0][INC_W-1:0] inc_i,
    input logic [COUNTERS-1:0]             read_clear_i,
    input logic                            saturate_event_o
);

  logic clear_beside_increment;

  always_comb begin
    clear_beside_increment = 1'b0;
    for (int c = 0; c < COUNTERS; c++) begin
      if (read_clear_i[c] && (inc_i[c] != '0)) begin
        clear_beside_increment = 1'b1;
      end
    end
  end

  mon_count_clear_beside_increment: cover property (@(posedge clk_i) rst_ni && clear_beside_increment);
  mon_count_saturates: cover property (@(posedge clk_i) rst_ni && saturate_event_o);

endmodule

module nrx_mon_reset_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic dp_rst_ni,
    input logic valid_i
);

  mon_datapath_reset_under_traffic: cover property (@(posedge clk_i) rst_ni && !dp_rst_ni && $past(dp_rst_ni) && valid_i);

endmodule

// BINDINGS
bind nrx_seq nrx_seq_cover u_cover (.*);
bind nrx_agc nrx_agc_cover u_cover (
    .amplitude_high(BandW'(amplitude_q) > target_high),
    .*
);
bind nrx_adapt nrx_adapt_cover u_cover (.*);
bind nrx_adapt_settle nrx_adapt_settle_cover u_cover (.*);
bind nrx_cdr_search nrx_cdr_search_cover u_cover (.*);
bind nrx_ffe nrx_ffe_cover u_cover (.*);
bind nrx_top nrx_top_cover u_cover (
    .swapped(ffe_stat.swapped),
    .relock(seq_stat.relock),
    .*
);
bind nrx_regs nrx_regs_cover u_cover (
    .pslverr(apb_rsp_o.pslverr),
    .*
);
bind nrx_mon_prbs nrx_mon_prbs_cover u_cover (.*);
bind nrx_mon_hist nrx_mon_hist_cover u_cover (.*);
bind nrx_ram_1r1w nrx_ram_cover #(.DEPTH(DEPTH)) u_cover (.*);
bind nrx_mon_eye nrx_mon_eye_cover u_cover (
    .zero_count(valid_q && count_q == '0),
    .nonzero_count(valid_q && count_q != '0),
    .*
);
bind nrx_mon_snr nrx_mon_snr_cover u_cover (.*);
bind nrx_mon_count nrx_mon_count_cover #(.COUNTERS(COUNTERS), .INC_W(INC_W)) u_cover (.*);
bind nrx_mon nrx_mon_reset_cover u_cover (
    .valid_i(y_i.valid),
    .*
);
