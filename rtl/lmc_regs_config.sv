// Shadow and active configuration

module lmc_regs_config
  import lmc_pkg::*;
  import lmc_regs_pkg::*;
#(
  parameter int unsigned LAYERS_MAX = LMC_LAYERS_MAX
) (
  input  logic            clk,
  input  logic            rst_n,
  input  lmc_regs_cfg_sel_t regs_config_sel,
  input  logic            regs_config_write,
  input  logic [31:0]     regs_config_wdata,
  input  logic            regs_config_init_start,
  input  logic            regs_config_commit_go,
  input  logic            seq_regs_commit_apply,
  input  logic            seq_regs_busy,
  output lmc_cfg_t        regs_all_cfg,
  output lmc_commit_req_t regs_seq_commit,
  output logic [31:0]     config_regs_rdata,
  output logic            config_regs_init_started,
  output logic            config_regs_pending,
  output logic            config_regs_switch_busy,
  output logic [1:0]      config_regs_set_locked,
  output logic            config_regs_commit_done
);

  localparam int unsigned SEL_W = LMC_BLOCK_SEL_W;
  localparam logic [1:0] LAYERS_LOG2_RESET = 2'($clog2(LAYERS_MAX));

  lmc_boot_cfg_t                           boot_q;
  logic                                    sr_request_q;
  lmc_map_cfg_t                            shadow_map_q;
  lmc_map_cfg_t                            active_map_q;
  lmc_regs_policy_t                        shadow_policy_q;
  lmc_regs_policy_t                        active_policy_q;
  logic                                    shadow_timing_sel_q;
  logic                                    active_timing_sel_q;
  lmc_timing_t [1:0]                       shadow_timing_q;
  lmc_timing_t [1:0]                       active_timing_q;
  lmc_mrw_t [1:0][LMC_MR_ENTRIES-1:0]      shadow_mrw_q;
  lmc_mrw_t [1:0][LMC_MR_ENTRIES-1:0]      active_mrw_q;
  logic                                    map_changed_q;
  logic                                    policy_changed_q;
  logic                                    timing_sel_changed_q;
  logic [1:0]                              set_changed_q;
  lmc_commit_req_t                         commit_q;
  logic                                    init_started_q;
  logic                                    switch_busy_q;

  logic [MAP_REGS-1:0]                     map_we;
  logic [POLICY_REGS-1:0]                  policy_we;
  logic [1:0][TS_REGS-1:0]                 timing_we;
  logic [1:0][LMC_MR_ENTRIES-1:0]          mrw_we;
  logic                                    timing_sel_we;
  logic                                    boot_we;
  logic                                    ctrl_we;
  logic                                    apply;
  logic                                    switch_end;
  logic                                    switch_request;
  logic [31:0]                             wdata;

  assign wdata = regs_config_wdata;

  // Write strobes per register
  assign map_we        = regs_config_write ? regs_config_sel.map : '0;
  assign policy_we     = regs_config_write ? regs_config_sel.policy : '0;
  assign timing_we     = regs_config_write ? regs_config_sel.ts : '0;
  assign mrw_we        = regs_config_write ? regs_config_sel.mr : '0;
  assign timing_sel_we = regs_config_write && regs_config_sel.timing_sel;
  assign boot_we       = regs_config_write && regs_config_sel.boot;
  assign ctrl_we       = regs_config_write && regs_config_sel.ctrl;

  // Commit events
  assign apply          = seq_regs_commit_apply && commit_q.valid;
  assign switch_request = timing_sel_changed_q && (shadow_timing_sel_q != active_timing_sel_q);
  assign switch_end     = switch_busy_q && !commit_q.valid && !seq_regs_busy;

  // Static and live registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boot_q <= '{layers_log2: LAYERS_LOG2_RESET, merged: 1'b0};
    end else if (boot_we) begin
      boot_q <= '{layers_log2: wdata[1:0], merged: wdata[4]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sr_request_q <= 1'b0;
    end else if (ctrl_we) begin
      sr_request_q <= wdata[0];
    end
  end

  // Address map shadow
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_map_q <= LMC_REGS_MAP_RESET;
    end else begin
      if (map_we[MAP_CAPACITY]) begin
        shadow_map_q.capacity_log2 <= wdata[SEL_W-1:0];
      end
      if (map_we[MAP_LAYER]) begin
        for (int i = 0; i < LMC_LAYER_W; i++) shadow_map_q.layer_sel[i] <= wdata[8*i+:SEL_W];
      end
      if (map_we[MAP_BANK]) begin
        for (int i = 0; i < LMC_BG_W; i++) shadow_map_q.bank_group_sel[i] <= wdata[8*i+:SEL_W];
        for (int i = 0; i < LMC_BA_W; i++) shadow_map_q.bank_sel[i] <= wdata[16+8*i+:SEL_W];
      end
      if (map_we[MAP_COL0]) begin
        for (int i = 0; i < 4; i++) shadow_map_q.col_sel[i] <= wdata[8*i+:SEL_W];
      end
      if (map_we[MAP_COL1]) begin
        for (int i = 0; i < 2; i++) shadow_map_q.col_sel[4+i] <= wdata[8*i+:SEL_W];
      end
      for (int r = 0; r < 4; r++) begin
        if (map_we[MAP_ROW0+r]) begin
          for (int i = 0; i < 4; i++) shadow_map_q.row_sel[4*r+i] <= wdata[8*i+:SEL_W];
        end
      end
    end
  end

  // Scheduler, refresh, power and scrub shadow
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_policy_q <= LMC_REGS_POLICY_RESET;
    end else begin
      if (policy_we[POL_SCHED]) begin
        shadow_policy_q.sched.in_order      <= wdata[0];
        shadow_policy_q.sched.wr_high_mark  <= wdata[14:8];
        shadow_policy_q.sched.wr_low_mark   <= wdata[22:16];
        shadow_policy_q.sched.switch_after  <= wdata[27:24];
        shadow_policy_q.sched.qos_threshold <= wdata[31:28];
      end
      if (policy_we[POL_AGE_CAP]) begin
        shadow_policy_q.sched.age_cap <= wdata[11:0];
      end
      if (policy_we[POL_PAGE]) begin
        shadow_policy_q.sched.page_idle <= wdata[7:0];
      end
      if (policy_we[POL_HIT_LIMIT]) begin
        shadow_policy_q.sched.hit_limit <= wdata[5:0];
      end
      if (policy_we[POL_REFRESH]) begin
        shadow_policy_q.refresh_enable <= wdata[0];
        shadow_policy_q.all_bank       <= wdata[1];
      end
      if (policy_we[POL_POWER]) begin
        shadow_policy_q.pd_enable <= wdata[0];
        shadow_policy_q.sr_enable <= wdata[1];
        shadow_policy_q.pd_idle   <= wdata[25:16];
      end
      if (policy_we[POL_SR_IDLE]) begin
        shadow_policy_q.sr_idle <= wdata[15:0];
      end
      if (policy_we[POL_SCRUB]) begin
        shadow_policy_q.scrub.enable <= wdata[0];
      end
      if (policy_we[POL_SCRUB_INTERVAL]) begin
        shadow_policy_q.scrub.interval <= wdata[19:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_timing_sel_q <= 1'b0;
    end else if (timing_sel_we) begin
      shadow_timing_sel_q <= wdata[0];
    end
  end

  // Timing set and mode-register table shadows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_timing_q <= {LMC_REGS_TS1_RESET, LMC_REGS_TS0_RESET};
      shadow_mrw_q    <= '0;
    end else begin
      for (int set = 0; set < 2; set++) begin
        if (timing_we[set][TS_ROW]) begin
          shadow_timing_q[set].t_rcd <= wdata[7:0];
          shadow_timing_q[set].t_rp  <= wdata[15:8];
          shadow_timing_q[set].t_ras <= wdata[23:16];
          shadow_timing_q[set].t_rc  <= wdata[31:24];
        end
        if (timing_we[set][TS_ACT]) begin
          shadow_timing_q[set].t_rrd_s <= wdata[7:0];
          shadow_timing_q[set].t_rrd_l <= wdata[15:8];
          shadow_timing_q[set].t_faw   <= wdata[23:16];
        end
        if (timing_we[set][TS_COL]) begin
          shadow_timing_q[set].t_ccd_s <= wdata[7:0];
          shadow_timing_q[set].t_ccd_l <= wdata[15:8];
          shadow_timing_q[set].t_rtp   <= wdata[23:16];
          shadow_timing_q[set].t_wr    <= wdata[31:24];
        end
        if (timing_we[set][TS_TURN]) begin
          shadow_timing_q[set].t_wtr_s <= wdata[7:0];
          shadow_timing_q[set].t_wtr_l <= wdata[15:8];
          shadow_timing_q[set].gap_rw  <= wdata[19:16];
          shadow_timing_q[set].gap_wr  <= wdata[27:24];
        end
        if (timing_we[set][TS_LAT]) begin
          shadow_timing_q[set].rl        <= wdata[5:0];
          shadow_timing_q[set].wl        <= wdata[13:8];
          shadow_timing_q[set].half_rate <= wdata[16];
        end
        if (timing_we[set][TS_REFI]) begin
          shadow_timing_q[set].t_refi <= wdata[15:0];
        end
        if (timing_we[set][TS_RFC]) begin
          shadow_timing_q[set].t_rfcpb <= wdata[9:0];
          shadow_timing_q[set].t_rfcab <= wdata[25:16];
        end
        if (timing_we[set][TS_PWR]) begin
          shadow_timing_q[set].t_xp  <= wdata[7:0];
          shadow_timing_q[set].t_cke <= wdata[15:8];
          shadow_timing_q[set].t_mrd <= wdata[23:16];
        end
        if (timing_we[set][TS_SREF]) begin
          shadow_timing_q[set].t_xs    <= wdata[9:0];
          shadow_timing_q[set].t_ckesr <= wdata[25:16];
        end
        for (int i = 0; i < LMC_MR_ENTRIES; i++) begin
          if (mrw_we[set][i]) begin
            shadow_mrw_q[set][i] <= '{enable: wdata[16], addr: wdata[15:8], data: wdata[7:0]};
          end
        end
      end
    end
  end

  // Track which groups changed since the last commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_changed_q        <= 1'b0;
      policy_changed_q     <= 1'b0;
      timing_sel_changed_q <= 1'b0;
    end else if (regs_config_init_start || apply) begin
      map_changed_q        <= 1'b0;
      policy_changed_q     <= 1'b0;
      timing_sel_changed_q <= 1'b0;
    end else begin
      map_changed_q        <= map_changed_q || (map_we != '0);
      policy_changed_q     <= policy_changed_q || (policy_we != '0);
      timing_sel_changed_q <= timing_sel_changed_q || timing_sel_we;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_changed_q <= '0;
    end else begin
      for (int set = 0; set < 2; set++) begin
        if (regs_config_init_start || regs_config_commit_go) begin
          set_changed_q[set] <= 1'b0;
        end else if (timing_we[set] != '0 || mrw_we[set] != '0) begin
          set_changed_q[set] <= 1'b1;
        end
      end
    end
  end

  // Pending commit as seen by the sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= '0;
    end else if (regs_config_commit_go) begin
      commit_q <= '{
        valid: 1'b1,
        map_change: map_changed_q,
        switch_set: switch_request,
        new_set: shadow_timing_sel_q
      };
    end else if (apply) begin
      commit_q <= '0;
    end
  end

  // Hold the switch state until the sequencer is idle again after the apply
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      switch_busy_q <= 1'b0;
    end else if (regs_config_commit_go) begin
      switch_busy_q <= switch_request;
    end else if (switch_end) begin
      switch_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_started_q <= 1'b0;
    end else if (regs_config_init_start) begin
      init_started_q <= 1'b1;
    end
  end

  // Copy shadows to the active record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_map_q <= LMC_REGS_MAP_RESET;
    end else if (regs_config_init_start || (apply && map_changed_q)) begin
      active_map_q <= shadow_map_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_policy_q <= LMC_REGS_POLICY_RESET;
    end else if (regs_config_init_start || (apply && policy_changed_q)) begin
      active_policy_q <= shadow_policy_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_timing_sel_q <= 1'b0;
    end else if (regs_config_init_start || (apply && timing_sel_changed_q)) begin
      active_timing_sel_q <= shadow_timing_sel_q;
    end
  end

  // Copy a changed timing set at COMMIT.GO. Only the inactive set can have
  // changed after INIT.START, and the sequencer reads it before the apply.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_timing_q <= {LMC_REGS_TS1_RESET, LMC_REGS_TS0_RESET};
      active_mrw_q    <= '0;
    end else begin
      for (int set = 0; set < 2; set++) begin
        if (regs_config_init_start || (regs_config_commit_go && set_changed_q[set])) begin
          active_timing_q[set] <= shadow_timing_q[set];
          active_mrw_q[set]    <= shadow_mrw_q[set];
        end
      end
    end
  end

  // Active record
  always_comb begin
    regs_all_cfg.boot       = boot_q;
    regs_all_cfg.map        = active_map_q;
    regs_all_cfg.sched      = active_policy_q.sched;
    regs_all_cfg.power      = '{
      refresh_enable: active_policy_q.refresh_enable,
      all_bank: active_policy_q.all_bank,
      pd_enable: active_policy_q.pd_enable,
      pd_idle: active_policy_q.pd_idle,
      sr_enable: active_policy_q.sr_enable,
      sr_idle: active_policy_q.sr_idle,
      sr_request: sr_request_q
    };
    regs_all_cfg.scrub      = active_policy_q.scrub;
    regs_all_cfg.timing_sel = active_timing_sel_q;
    regs_all_cfg.timing     = active_timing_q;
    regs_all_cfg.mrw        = active_mrw_q;
  end

  // Status toward the access logic
  assign regs_seq_commit          = commit_q;
  assign config_regs_init_started = init_started_q;
  assign config_regs_pending      = commit_q.valid;
  assign config_regs_switch_busy  = switch_busy_q;
  assign config_regs_commit_done  = (apply && !commit_q.switch_set) || switch_end;

  always_comb begin
    for (int set = 0; set < 2; set++) begin
      config_regs_set_locked[set] = init_started_q && (active_timing_sel_q == set[0] || switch_busy_q);
    end
  end

  // Read back shadows and static and live registers
  always_comb begin
    config_regs_rdata = '0;

    if (regs_config_sel.ctrl) begin
      config_regs_rdata[0] |= sr_request_q;
    end
    if (regs_config_sel.boot) begin
      config_regs_rdata[1:0] |= boot_q.layers_log2;
      config_regs_rdata[4]   |= boot_q.merged;
    end

    if (regs_config_sel.map[MAP_CAPACITY]) begin
      config_regs_rdata[SEL_W-1:0] |= shadow_map_q.capacity_log2;
    end
    if (regs_config_sel.map[MAP_LAYER]) begin
      for (int i = 0; i < LMC_LAYER_W; i++) config_regs_rdata[8*i+:SEL_W] |= shadow_map_q.layer_sel[i];
    end
    if (regs_config_sel.map[MAP_BANK]) begin
      for (int i = 0; i < LMC_BG_W; i++) config_regs_rdata[8*i+:SEL_W] |= shadow_map_q.bank_group_sel[i];
      for (int i = 0; i < LMC_BA_W; i++) config_regs_rdata[16+8*i+:SEL_W] |= shadow_map_q.bank_sel[i];
    end
    if (regs_config_sel.map[MAP_COL0]) begin
      for (int i = 0; i < 4; i++) config_regs_rdata[8*i+:SEL_W] |= shadow_map_q.col_sel[i];
    end
    if (regs_config_sel.map[MAP_COL1]) begin
      for (int i = 0; i < 2; i++) config_regs_rdata[8*i+:SEL_W] |= shadow_map_q.col_sel[4+i];
    end
    for (int r = 0; r < 4; r++) begin
      if (regs_config_sel.map[MAP_ROW0+r]) begin
        for (int i = 0; i < 4; i++) config_regs_rdata[8*i+:SEL_W] |= shadow_map_q.row_sel[4*r+i];
      end
    end

    if (regs_config_sel.policy[POL_SCHED]) begin
      config_regs_rdata[0]     |= shadow_policy_q.sched.in_order;
      config_regs_rdata[14:8]  |= shadow_policy_q.sched.wr_high_mark;
      config_regs_rdata[22:16] |= shadow_policy_q.sched.wr_low_mark;
      config_regs_rdata[27:24] |= shadow_policy_q.sched.switch_after;
      config_regs_rdata[31:28] |= shadow_policy_q.sched.qos_threshold;
    end
    if (regs_config_sel.policy[POL_AGE_CAP]) begin
      config_regs_rdata[11:0] |= shadow_policy_q.sched.age_cap;
    end
    if (regs_config_sel.policy[POL_PAGE]) begin
      config_regs_rdata[7:0] |= shadow_policy_q.sched.page_idle;
    end
    if (regs_config_sel.policy[POL_HIT_LIMIT]) begin
      config_regs_rdata[5:0] |= shadow_policy_q.sched.hit_limit;
    end
    if (regs_config_sel.policy[POL_REFRESH]) begin
      config_regs_rdata[0] |= shadow_policy_q.refresh_enable;
      config_regs_rdata[1] |= shadow_policy_q.all_bank;
    end
    if (regs_config_sel.policy[POL_POWER]) begin
      config_regs_rdata[0]     |= shadow_policy_q.pd_enable;
      config_regs_rdata[1]     |= shadow_policy_q.sr_enable;
      config_regs_rdata[25:16] |= shadow_policy_q.pd_idle;
    end
    if (regs_config_sel.policy[POL_SR_IDLE]) begin
      config_regs_rdata[15:0] |= shadow_policy_q.sr_idle;
    end
    if (regs_config_sel.policy[POL_SCRUB]) begin
      config_regs_rdata[0] |= shadow_policy_q.scrub.enable;
    end
    if (regs_config_sel.policy[POL_SCRUB_INTERVAL]) begin
      config_regs_rdata[19:0] |= shadow_policy_q.scrub.interval;
    end
    if (regs_config_sel.timing_sel) begin
      config_regs_rdata[0] |= shadow_timing_sel_q;
    end

    for (int set = 0; set < 2; set++) begin
      if (regs_config_sel.ts[set][TS_ROW]) begin
        config_regs_rdata |= {shadow_timing_q[set].t_rc, shadow_timing_q[set].t_ras,
                              shadow_timing_q[set].t_rp, shadow_timing_q[set].t_rcd};
      end
      if (regs_config_sel.ts[set][TS_ACT]) begin
        config_regs_rdata[23:0] |= {shadow_timing_q[set].t_faw, shadow_timing_q[set].t_rrd_l,
                                    shadow_timing_q[set].t_rrd_s};
      end
      if (regs_config_sel.ts[set][TS_COL]) begin
        config_regs_rdata |= {shadow_timing_q[set].t_wr, shadow_timing_q[set].t_rtp,
                              shadow_timing_q[set].t_ccd_l, shadow_timing_q[set].t_ccd_s};
      end
      if (regs_config_sel.ts[set][TS_TURN]) begin
        config_regs_rdata[7:0]   |= shadow_timing_q[set].t_wtr_s;
        config_regs_rdata[15:8]  |= shadow_timing_q[set].t_wtr_l;
        config_regs_rdata[19:16] |= shadow_timing_q[set].gap_rw;
        config_regs_rdata[27:24] |= shadow_timing_q[set].gap_wr;
      end
      if (regs_config_sel.ts[set][TS_LAT]) begin
        config_regs_rdata[5:0]  |= shadow_timing_q[set].rl;
        config_regs_rdata[13:8] |= shadow_timing_q[set].wl;
        config_regs_rdata[16]   |= shadow_timing_q[set].half_rate;
      end
      if (regs_config_sel.ts[set][TS_REFI]) begin
        config_regs_rdata[15:0] |= shadow_timing_q[set].t_refi;
      end
      if (regs_config_sel.ts[set][TS_RFC]) begin
        config_regs_rdata[9:0]   |= shadow_timing_q[set].t_rfcpb;
        config_regs_rdata[25:16] |= shadow_timing_q[set].t_rfcab;
      end
      if (regs_config_sel.ts[set][TS_PWR]) begin
        config_regs_rdata[23:0] |= {shadow_timing_q[set].t_mrd, shadow_timing_q[set].t_cke,
                                    shadow_timing_q[set].t_xp};
      end
      if (regs_config_sel.ts[set][TS_SREF]) begin
        config_regs_rdata[9:0]   |= shadow_timing_q[set].t_xs;
        config_regs_rdata[25:16] |= shadow_timing_q[set].t_ckesr;
      end
      for (int i = 0; i < LMC_MR_ENTRIES; i++) begin
        if (regs_config_sel.mr[set][i]) begin
          config_regs_rdata[16:0] |= {shadow_mrw_q[set][i].enable, shadow_mrw_q[set][i].addr,
                                      shadow_mrw_q[set][i].data};
        end
      end
    end
  end

endmodule
