// Behavioral DRAM stack

module lmc_stack_model
  import lmc_pkg::*;
#(
  parameter int unsigned BANKS_PER_LAYER = LMC_BANKS_PER_LAYER,
  parameter int unsigned INIT_DELAY      = 20,
  parameter int unsigned TRAIN_DELAY     = 30,
  parameter int unsigned RETRAIN_DELAY   = 40,
  parameter int unsigned RATE_DELAY      = 8
) (
  input  logic                                     clk,
  input  logic                                     rst_n,

  input  logic [1:0]                               phy_row_valid,
  input  logic [1:0][3:0]                          phy_row_op,
  input  logic [1:0]                               phy_row_all_layers,
  input  logic [1:0][LMC_LAYER_W-1:0]              phy_row_layer,
  input  logic [1:0][LMC_BANK_W-1:0]               phy_row_bank,
  input  logic [1:0][LMC_ROW_W-1:0]                phy_row_addr,
  input  logic [1:0][7:0]                          phy_row_mr_addr,
  input  logic [1:0][7:0]                          phy_row_mr_data,

  input  logic                                     phy_col_valid,
  input  logic                                     phy_col_write,
  input  logic                                     phy_col_auto_pre,
  input  logic [LMC_LAYER_W-1:0]                   phy_col_layer,
  input  logic                                     phy_col_layer_group,
  input  logic [LMC_BANK_W-1:0]                    phy_col_bank,
  input  logic [LMC_COL_W-1:0]                     phy_col_addr,

  input  logic [LMC_LANES-1:0][LMC_BEAT_BITS-1:0]  phy_wr_data,
  input  logic [LMC_LANES-1:0][LMC_BEAT_CHECK-1:0] phy_wr_check,
  input  logic [LMC_LANES-1:0][LMC_BEAT_WORDS-1:0] phy_wr_mask,
  input  logic [LMC_LANES-1:0]                     phy_wr_valid,

  output logic [LMC_LANES-1:0][LMC_BEAT_BITS-1:0]  phy_rd_data,
  output logic [LMC_LANES-1:0][LMC_BEAT_CHECK-1:0] phy_rd_check,
  output logic [LMC_LANES-1:0]                     phy_rd_valid,

  input  logic                                     phy_frame_start,

  output logic                                     phy_init_done,
  input  logic                                     phy_train_req,
  output logic                                     phy_train_ack,
  output logic                                     phy_train_done,
  output logic                                     phy_retrain_req,
  input  logic                                     phy_retrain_ack,
  output logic                                     phy_retrain_done,

  input  logic                                     phy_rate_req,
  input  logic                                     phy_rate_half,
  output logic                                     phy_rate_ack,

  output logic [1:0]                               phy_temp_rate
);

  localparam int unsigned LAYERS = LMC_LAYERS_MAX;
  localparam int unsigned BANKS  = BANKS_PER_LAYER;
  localparam longint      NEVER  = -(64'sd1 << 40);
  localparam int unsigned PRINT_LIMIT = 30;

  // The test changes the refresh mode in the cycle it sees the commit's interrupt, at most this many cycles
  // after the controller's commit cycle
  localparam int unsigned COMMIT_DOUBT = 4;

  // SECDED data masks of check bits 0 to 7, and the syndrome of a poisoned word
  localparam logic [63:0] ECC_MASK [8] = '{
    64'hDF04225844B12CB7, 64'hEF0844A88952555B, 64'hF710893112649A6D, 64'h7B2111C22388E38E,
    64'hBD421E043C0F03F0, 64'h3E83E007C00FFC00, 64'hC0FC0007FFF00000, 64'h00FFFFF800000000
  };
  localparam logic [7:0]  ECC_POISON = 8'h03;


  // Output registers, driven with nonblocking assignments each edge
  logic                                     init_done_r;
  logic                                     train_ack_r;
  logic                                     train_done_r;
  logic                                     retrain_req_r;
  logic                                     retrain_done_r;
  logic                                     rate_ack_r;
  logic [LMC_LANES-1:0]                     rd_valid_r;
  logic [LMC_LANES-1:0][LMC_BEAT_BITS-1:0]  rd_data_r;
  logic [LMC_LANES-1:0][LMC_BEAT_CHECK-1:0] rd_check_r;

  typedef logic [LMC_BEAT_CHECK+LMC_BEAT_BITS-1:0] beat_word_t;

  // One scheduled beat of a burst
  typedef struct {
    bit          write;
    int unsigned layer;
    int unsigned bank;
    int unsigned row;
    int unsigned col;
    int unsigned beat;
    bit          drop;
    int          record;
  } beat_slot_t;

  // Words written by one write burst
  typedef struct {
    longint      cycle;
    int unsigned layer;
    int unsigned bank;
    int unsigned row;
    int unsigned col;
    logic [7:0]  words;
  } write_record_t;

  typedef enum int unsigned {
    STATE_ACTIVE,
    STATE_POWERDOWN,
    STATE_SELFREFRESH
  } power_state_e;

  // Configuration
  int unsigned  cfg_layers;
  bit           cfg_merged;
  lmc_timing_t  cfg_timing [2];
  int unsigned  cfg_set;
  int           cfg_pending_set;
  bit           cfg_refresh_enable;
  bit           cfg_all_bank;
  bit           cfg_check_refresh;

  // Bank state
  bit           bank_open      [LAYERS][BANKS];
  int unsigned  bank_row       [LAYERS][BANKS];
  longint       bank_act       [LAYERS][BANKS];
  longint       bank_pre       [LAYERS][BANKS];
  longint       bank_rd        [LAYERS][BANKS];
  longint       bank_wr        [LAYERS][BANKS];
  longint       bank_actref    [LAYERS][BANKS];
  longint       bank_refpb     [LAYERS][BANKS];
  longint       bank_close_at  [LAYERS][BANKS];

  // Layer state
  longint       layer_faw      [LAYERS][$];
  longint       layer_refab    [LAYERS];
  longint       layer_rd_group [LAYERS][4];
  longint       layer_wr_group [LAYERS][4];
  int unsigned  layer_pointer  [LAYERS];

  // Channel state
  power_state_e power_state;
  longint       chan_mrw;
  longint       chan_pde;
  longint       chan_pdx;
  longint       chan_sre;
  longint       chan_srx;
  longint       chan_last_rd_end;
  longint       chan_last_wr_end;
  longint       chan_last_ref_end;

  // Refresh debt
  bit           debt_started;
  longint       debt_start_cycle;
  int           debt           [LAYERS];
  int unsigned  debt_timer     [LAYERS];
  int unsigned  debt_interval  [LAYERS];
  int unsigned  debt_slack     [LAYERS];
  longint       excess_start   [LAYERS];
  int           excess_debt    [LAYERS];
  bit           excess_judged  [LAYERS];
  int           debt_max_seen;
  int           debt_min_seen;

  // Frames and slots
  longint       cyc;
  longint       frame_anchor;
  bit           frame_locked;
  bit           frame_resync;
  bit           frame_sr_anchor;
  beat_slot_t   slot_owner     [longint];
  bit           slot_dir       [longint];
  longint       dir_last_slot  [2];
  int unsigned  slot_beats     [longint];

  // Stored data, keyed by layer, bank, row, column and beat
  beat_word_t   storage        [longint];

  // Recent write bursts, numbered from the first one
  write_record_t write_log      [$];
  longint       write_log_base;

  // Layers whose refresh was forced when self-refresh was entered
  bit           sre_forced     [LAYERS];

  // Injected faults
  longint       spurious_at    [$];
  int unsigned  spurious_lane  [$];
  int           drop_next_beat;

  // Statistics
  longint       stat_data_slots [LAYERS];
  longint       stat_total_slots[LAYERS];
  longint       stat_commands   [16];
  longint       stat_reads;
  longint       stat_writes;
  int unsigned  violation_count;
  string        violation_log [$];

  // Handshake state
  int unsigned  init_count;
  int unsigned  train_count;
  bit           train_busy;
  bit           train_req_seen;
  int unsigned  retrain_count;
  bit           retrain_wanted;
  int unsigned  rate_count;
  bit           rate_busy;
  bit           rate_half;
  bit           rate_changed;
  bit           retrain_ack_seen;
  bit           retrain_done_seen;
  bit           retrain_done_before;
  longint       retrain_grants;

  // Report one violation
  function automatic void violation(input string message);
    violation_count++;
    violation_log.push_back(message);
    if (violation_count <= PRINT_LIMIT) begin
      $display("stack model violation: cycle %0d: %s", cyc, message);
    end
  endfunction

  // Query the active timing set
  function automatic lmc_timing_t ts();
    return cfg_timing[cfg_set];
  endfunction

  function automatic int unsigned beats_per_cycle();
    return rate_half ? 2 : 4;
  endfunction

  function automatic int unsigned frame_cycles();
    int unsigned slots;
    slots = (cfg_layers > 4) ? cfg_layers : 4;
    return slots / beats_per_cycle();
  endfunction

  function automatic int unsigned burst_span();
    if (cfg_merged) begin
      return 4 / beats_per_cycle() - 1;
    end
    return (3 * cfg_layers) / beats_per_cycle();
  endfunction

  function automatic int unsigned scope_layers();
    return cfg_merged ? 1 : cfg_layers;
  endfunction

  function automatic longint storage_key(input int unsigned layer, input int unsigned bank,
                                         input int unsigned row, input int unsigned col,
                                         input int unsigned beat);
    return (longint'(layer) << 28) | (longint'(bank) << 24) | (longint'(row) << 8) |
           (longint'(col) << 2) | longint'(beat);
  endfunction

  // Test interface: configuration
  function automatic void configure(input int unsigned layers, input bit merged);
    cfg_layers = layers;
    cfg_merged = merged;
  endfunction

  function automatic void load_timing(input int unsigned set, input lmc_timing_t timing);
    cfg_timing[set] = timing;
  endfunction

  function automatic void select_set(input int unsigned set);
    cfg_set   = set;
    rate_half = cfg_timing[set].half_rate;
  endfunction

  // Announce the set a commit will switch to; it takes effect as the switch sequence states
  function automatic void expect_switch(input int unsigned set);
    cfg_pending_set = int'(set);
  endfunction

  // Active set and rate as the model holds them
  function automatic int unsigned active_set();
    return cfg_set;
  endfunction

  function automatic bit expected_rate_half();
    return cfg_timing[cfg_set].half_rate;
  endfunction

  function automatic bit in_self_refresh();
    return power_state == STATE_SELFREFRESH;
  endfunction

  function automatic void set_refresh(input bit enable, input bit all_bank);
    cfg_refresh_enable = enable;
    cfg_all_bank       = all_bank;
  endfunction

  function automatic void set_refresh_check(input bit enable);
    cfg_check_refresh = enable;
  endfunction

  // The controller samples the rate up to 2 cycles late, so the interval that starts next may still use the
  // old rate. Allow one beyond the bound until that interval has ended too.
  function automatic void set_temp_rate(input logic [1:0] rate);
    phy_temp_rate = rate;
    for (int l = 0; l < LAYERS; l++) begin
      debt_slack[l] = 2;
    end
  endfunction

  // Change the refresh mode at a commit, in the cycle the test sees it
  //
  // A change of ALL_BANK lets the interval that runs across the commit end in either unit, so one beyond a
  // limit is allowed until the next interval has ended too. A change of ENABLE alone gets no such slack,
  // because the timers stop and start again equally late and so stay in step with the controller's. Only
  // a rise in the last few cycles before the timers stop may be one the controller never counted, so a
  // debt beyond a limit that began there is dropped.
  function automatic void change_refresh(input bit enable, input bit all_bank);
    for (int l = 0; l < LAYERS; l++) begin
      if (cfg_refresh_enable && !enable && excess_start[l] != NEVER && !excess_judged[l]) begin
        excess_start[l] = NEVER;
      end
      if (all_bank != cfg_all_bank) begin
        debt_slack[l] = 2;
      end
    end
    cfg_refresh_enable = enable;
    cfg_all_bank       = all_bank;
  endfunction

  // Test interface: faults
  function automatic void flip_bits(input int unsigned layer, input int unsigned bank,
                                    input int unsigned row, input int unsigned col,
                                    input int unsigned beat, input beat_word_t mask);
    longint key;
    key = storage_key(layer, bank, row, col, beat);
    if (!storage.exists(key)) begin
      storage[key] = '0;
    end
    storage[key] ^= mask;
  endfunction

  function automatic beat_word_t peek(input int unsigned layer, input int unsigned bank,
                                      input int unsigned row, input int unsigned col,
                                      input int unsigned beat);
    longint key;
    key = storage_key(layer, bank, row, col, beat);
    return storage.exists(key) ? storage[key] : '0;
  endfunction

  function automatic void inject_spurious_valid(input int unsigned cycle_offset,
                                                input int unsigned lane);
    spurious_at.push_back(cyc + cycle_offset);
    spurious_lane.push_back(lane);
  endfunction

  // Leave out beat number `beat` of the next read burst presented
  function automatic void drop_beat(input int unsigned beat);
    drop_next_beat = int'(beat);
  endfunction

  function automatic void request_retrain();
    retrain_wanted = 1'b1;
  endfunction

  // Test interface: slot queries for directed stimulus
  function automatic bit place_probe(input longint start_cycle, input int unsigned layer,
                                     input int unsigned group);
    longint slots [4];
    if (!frame_locked) begin
      return 1'b0;
    end
    return place_burst(start_cycle, layer, group, slots);
  endfunction

  // Beat index of the write expected in a cycle and lane, or -1
  function automatic int expected_write_beat(input longint at, input int unsigned lane);
    longint global;
    global = at * beats_per_cycle() + lane;
    if (lane < beats_per_cycle() && slot_owner.exists(global) && slot_owner[global].write) begin
      return int'(slot_owner[global].beat);
    end
    return -1;
  endfunction

  // Test interface: results
  function automatic int unsigned violations();
    return violation_count;
  endfunction

  // Words written by each write burst to one line since a cycle, oldest first
  function automatic void line_writes(input int unsigned layer, input int unsigned bank,
                                      input int unsigned row, input int unsigned col,
                                      input longint since, output logic [7:0] words [$],
                                      output longint cycles [$]);
    words.delete();
    cycles.delete();
    foreach (write_log[index]) begin
      if (write_log[index].cycle >= since && write_log[index].bank == bank &&
          write_log[index].row == row && write_log[index].col == col &&
          (cfg_merged || write_log[index].layer == layer)) begin
        words.push_back(write_log[index].words);
        cycles.push_back(write_log[index].cycle);
      end
    end
  endfunction

  // True when a violation after the first `since` ones mentions `text`
  function automatic bit violation_seen(input int unsigned since, input string text);
    for (int index = int'(since); index < violation_log.size(); index++) begin
      for (int at = 0; at + text.len() <= violation_log[index].len(); at++) begin
        if (violation_log[index].substr(at, at + text.len() - 1) == text) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic void mark_stats();
    for (int l = 0; l < LAYERS; l++) begin
      stat_data_slots[l]  = 0;
      stat_total_slots[l] = 0;
    end
  endfunction

  function automatic real slot_use(input int layer);
    longint data_slots;
    longint total_slots;
    data_slots  = 0;
    total_slots = 0;
    for (int l = 0; l < LAYERS; l++) begin
      if (layer < 0 || layer == l) begin
        data_slots  += stat_data_slots[l];
        total_slots += stat_total_slots[l];
      end
    end
    return (total_slots == 0) ? 0.0 : real'(data_slots) / real'(total_slots);
  endfunction

  function automatic longint data_slots(input int unsigned layer);
    return stat_data_slots[layer];
  endfunction

  function automatic longint command_count(input lmc_row_op_e op);
    return stat_commands[op];
  endfunction

  function automatic int refresh_debt(input int unsigned layer);
    return debt[layer];
  endfunction

  // Cycles into the running refresh interval of a layer, and its length
  function automatic int unsigned refresh_timer(input int unsigned layer);
    return debt_timer[layer];
  endfunction

  function automatic int unsigned refresh_interval(input int unsigned layer);
    return debt_interval[layer];
  endfunction

  // Bank that the next REFPB to a layer must go to
  function automatic int unsigned refresh_pointer(input int unsigned layer);
    return layer_pointer[layer];
  endfunction

  function automatic longint retrain_count_granted();
    return retrain_grants;
  endfunction

  function automatic bit retrain_acknowledged();
    return phy_retrain_ack;
  endfunction

  // Replace every number in a violation message by N
  function automatic string violation_kind(input string message);
    string kind;
    bit    in_number;
    kind      = "";
    in_number = 1'b0;
    for (int index = 0; index < message.len(); index++) begin
      if (message[index] >= "0" && message[index] <= "9") begin
        if (!in_number) kind = {kind, "N"};
        in_number = 1'b1;
      end else begin
        kind      = $sformatf("%s%c", kind, message[index]);
        in_number = 1'b0;
      end
    end
    return kind;
  endfunction

  function automatic void summary();
    int unsigned kinds [string];

    // Count the violations by kind once more are logged than printed
    if (violation_count > PRINT_LIMIT) begin
      foreach (violation_log[index]) begin
        string kind;
        kind = violation_kind(violation_log[index]);
        if (!kinds.exists(kind)) kinds[kind] = 0;
        kinds[kind]++;
      end
      foreach (kinds[kind]) begin
        $display("stack model: %0d violations of the kind: %s", kinds[kind], kind);
      end
    end
    $display("stack model: %0d violations, %0d reads, %0d writes, %0d ACT, %0d REFPB, %0d REFAB, slot use %0.1f%%, debt %0d to %0d",
             violation_count, stat_reads, stat_writes, stat_commands[LMC_ROW_ACT],
             stat_commands[LMC_ROW_REFPB], stat_commands[LMC_ROW_REFAB], 100.0 * slot_use(-1),
             debt_min_seen, debt_max_seen);
  endfunction

  // Clear controller-facing state on a core reset
  function automatic void reset_state();
    for (int l = 0; l < LAYERS; l++) begin
      for (int b = 0; b < BANKS; b++) begin
        bank_open[l][b]     = 1'b0;
        bank_row[l][b]      = 0;
        bank_act[l][b]      = NEVER;
        bank_pre[l][b]      = NEVER;
        bank_rd[l][b]       = NEVER;
        bank_wr[l][b]       = NEVER;
        bank_actref[l][b]   = NEVER;
        bank_refpb[l][b]    = NEVER;
        bank_close_at[l][b] = NEVER;
      end
      layer_faw[l].delete();
      layer_refab[l]   = NEVER;
      layer_pointer[l] = 0;
      for (int g = 0; g < 4; g++) begin
        layer_rd_group[l][g] = NEVER;
        layer_wr_group[l][g] = NEVER;
      end
      debt[l]          = 0;
      debt_timer[l]    = 0;
      debt_interval[l] = 0;
      debt_slack[l]    = 0;
      excess_start[l]  = NEVER;
      excess_debt[l]   = 0;
      excess_judged[l] = 1'b0;
      sre_forced[l]    = 1'b0;
    end
    power_state       = STATE_ACTIVE;
    chan_mrw          = NEVER;
    chan_pde          = NEVER;
    chan_pdx          = NEVER;
    chan_sre          = NEVER;
    chan_srx          = NEVER;
    chan_last_rd_end  = NEVER;
    chan_last_wr_end  = NEVER;
    chan_last_ref_end = NEVER;
    debt_started      = 1'b0;
    frame_locked      = 1'b0;
    frame_resync      = 1'b0;
    frame_sr_anchor   = 1'b0;
    slot_owner.delete();
    slot_dir.delete();
    slot_beats.delete();
    dir_last_slot     = '{NEVER, NEVER};
    cfg_pending_set   = -1;
    train_busy        = 1'b0;
    train_req_seen    = 1'b0;
    rate_busy         = 1'b0;
    rate_changed      = 1'b0;
    retrain_ack_seen  = 1'b0;
    retrain_done_seen = 1'b0;
    retrain_done_before = 1'b0;
  endfunction

  initial begin
    cfg_layers         = 4;
    cfg_merged         = 1'b0;
    cfg_set            = 0;
    cfg_refresh_enable = 1'b1;
    cfg_all_bank       = 1'b0;
    cfg_check_refresh  = 1'b1;
    cfg_timing[0]      = '0;
    cfg_timing[1]      = '0;
    rate_half          = 1'b0;
    drop_next_beat     = -1;
    violation_count    = 0;
    write_log_base     = 0;
    debt_max_seen      = 0;
    debt_min_seen      = 0;
    retrain_wanted     = 1'b0;
    retrain_grants     = 0;
    phy_temp_rate      = 2'd0;
    stat_reads         = 0;
    stat_writes        = 0;
    for (int op = 0; op < 16; op++) begin
      stat_commands[op] = 0;
    end
    mark_stats();
    cyc = 0;
    reset_state();
  end

  // Check that a command comes late enough after an earlier one
  function automatic void need(input longint earlier, input longint distance, input string rule);
    if (earlier != NEVER && cyc < earlier + distance) begin
      violation($sformatf("%s: %0d cycles after, needs %0d", rule, cyc - earlier, distance));
    end
  endfunction

  // Layers a command with this scope reaches (rank index 0 when merged)
  function automatic void scope_of(input bit all_layers, input int unsigned layer,
                                   output int unsigned first, output int unsigned last);
    if (cfg_merged) begin
      first = 0;
      last  = 0;
    end else if (all_layers) begin
      first = 0;
      last  = cfg_layers - 1;
    end else begin
      first = layer;
      last  = layer;
    end
  endfunction

  // Rules shared by every command
  function automatic void check_common(input int unsigned first, input int unsigned last);
    need(chan_mrw, ts().t_mrd, "any command after MRW (tMRD)");
    need(chan_pdx, ts().t_xp, "any command after PDX (tXP)");
    need(chan_srx, ts().t_xs, "any command after SRX (tXS)");
    for (int unsigned l = first; l <= last; l++) begin
      need(layer_refab[l], ts().t_rfcab, "any command after REFAB (tRFCab)");
    end
    if (phy_train_req) begin
      violation("command while training is requested");
    end
    if (phy_retrain_ack) begin
      violation("command while retraining is acknowledged");
    end
  endfunction

  // A layer whose refresh was forced at SRE takes that refresh before any other command
  function automatic void check_sre_refresh(input int unsigned first, input int unsigned last,
                                            input bit refresh, input string what);
    for (int unsigned l = first; l <= last; l++) begin
      if (sre_forced[l] && !refresh) begin
        violation($sformatf("%s to layer %0d before the refresh forced at SRE", what, l));
      end
      sre_forced[l] = 1'b0;
    end
  endfunction

  // Precharge completion of every bank in a scope
  function automatic void check_all_precharged(input int unsigned first, input int unsigned last,
                                               input string what);
    for (int unsigned l = first; l <= last; l++) begin
      for (int b = 0; b < BANKS; b++) begin
        if (bank_open[l][b]) begin
          violation($sformatf("%s with layer %0d bank %0d open", what, l, b));
        end
        need(bank_pre[l][b], ts().t_rp, {what, " after PRE (tRP)"});
        if (bank_close_at[l][b] != NEVER) begin
          need(bank_close_at[l][b], ts().t_rp, {what, " after auto-precharge (tRP)"});
        end
      end
    end
  endfunction

  function automatic void check_pre_bank(input int unsigned l, input int unsigned b, input string what);
    need(bank_act[l][b], ts().t_ras, {what, " after ACT (tRAS)"});
    need(bank_rd[l][b], ts().t_rtp, {what, " after RD (tRTP)"});
    need(bank_wr[l][b], ts().wl + burst_span() + ts().t_wr, {what, " after WR (WL+D+tWR)"});
  endfunction

  function automatic void check_actref(input int unsigned l, input int unsigned b, input string what);
    for (int other = 0; other < BANKS; other++) begin
      if (other != int'(b)) begin
        if ((other / 4) == (b / 4)) begin
          need(bank_actref[l][other], ts().t_rrd_l, {what, " after ACT/REFPB same group (tRRD_L)"});
        end else begin
          need(bank_actref[l][other], ts().t_rrd_s, {what, " after ACT/REFPB other group (tRRD_S)"});
        end
      end
    end
    if (layer_faw[l].size() >= 4) begin
      need(layer_faw[l][layer_faw[l].size()-4], ts().t_faw, {what, " in four-activate window (tFAW)"});
    end
  endfunction

  function automatic void note_actref(input int unsigned l, input int unsigned b);
    bank_actref[l][b] = cyc;
    layer_faw[l].push_back(cyc);
    if (layer_faw[l].size() > 4) begin
      void'(layer_faw[l].pop_front());
    end
  endfunction

  // Retire auto-precharges whose time has come
  function automatic void settle_auto_precharge();
    for (int l = 0; l < LAYERS; l++) begin
      for (int b = 0; b < BANKS; b++) begin
        if (bank_close_at[l][b] != NEVER && cyc >= bank_close_at[l][b]) begin
          bank_pre[l][b]      = bank_close_at[l][b];
          bank_close_at[l][b] = NEVER;
        end
      end
    end
  endfunction

  // Compute the check bits of one 64-bit word
  function automatic logic [7:0] ecc_check_bits(input logic [63:0] data);
    logic [7:0] check;
    for (int index = 0; index < 8; index++) begin
      check[index] = ^(data & ECC_MASK[index]);
    end
    return check;
  endfunction

  // Check that the fields a row command does not use are zero
  function automatic void check_row_fields(input int unsigned port, input lmc_row_op_e op);
    bit    channel;
    string scope;
    channel = op inside {LMC_ROW_PDE, LMC_ROW_PDX, LMC_ROW_SRE, LMC_ROW_SRX, LMC_ROW_MRW};
    scope   = "";
    if (!channel) scope = " in the merged organization";
    if ((channel || cfg_merged) && !phy_row_all_layers[port]) begin
      violation($sformatf("%s on row port %0d without phy_row_all_layers%s", op.name(), port, scope));
    end
    if (phy_row_all_layers[port] && phy_row_layer[port] != '0) begin
      violation($sformatf("%s on row port %0d carries %0d in phy_row_layer with phy_row_all_layers high", op.name(),
                          port, phy_row_layer[port]));
    end
    if (!(op inside {LMC_ROW_ACT, LMC_ROW_PRE, LMC_ROW_REFPB}) && phy_row_bank[port] != '0) begin
      violation($sformatf("%s on row port %0d carries %0d in phy_row_bank, which it does not use", op.name(), port,
                          phy_row_bank[port]));
    end
    if (op != LMC_ROW_ACT && phy_row_addr[port] != '0) begin
      violation($sformatf("%s on row port %0d carries %0d in phy_row_addr, which it does not use", op.name(), port,
                          phy_row_addr[port]));
    end
    if (op != LMC_ROW_MRW && (phy_row_mr_addr[port] != '0 || phy_row_mr_data[port] != '0)) begin
      violation($sformatf("%s on row port %0d carries 0x%02h in phy_row_mr_addr and 0x%02h in phy_row_mr_data, which it does not use",
                          op.name(), port, phy_row_mr_addr[port], phy_row_mr_data[port]));
    end
  endfunction

  // One row command
  function automatic void row_command(input int unsigned port);
    lmc_row_op_e op;
    int unsigned first;
    int unsigned last;
    int unsigned layer;
    int unsigned bank;
    op    = lmc_row_op_e'(phy_row_op[port]);
    layer = phy_row_layer[port];
    bank  = phy_row_bank[port];
    stat_commands[op]++;
    scope_of(phy_row_all_layers[port], layer, first, last);

    if (op == LMC_ROW_NOP || op > LMC_ROW_MRW) begin
      violation($sformatf("row port %0d: invalid command %0d", port, op));
      return;
    end
    check_row_fields(port, op);
    if (port == 1 && (cfg_merged || phy_row_all_layers[1])) begin
      violation("row port 1 used for a merged or channel-wide command");
    end
    if (!cfg_merged && !phy_row_all_layers[port] && (layer % 2) != port) begin
      violation($sformatf("row port %0d carries a command to layer %0d", port, layer));
    end
    if (!cfg_merged && !phy_row_all_layers[port] && layer >= cfg_layers) begin
      violation($sformatf("command to layer %0d beyond the layer count", layer));
      return;
    end
    if (bank >= BANKS) begin
      violation($sformatf("bank %0d beyond the bank count", bank));
      return;
    end

    // Power states allow only their exit
    if (power_state == STATE_POWERDOWN && op != LMC_ROW_PDX) begin
      violation($sformatf("%s in power-down", op.name()));
    end
    if (power_state == STATE_SELFREFRESH && op != LMC_ROW_SRX) begin
      violation($sformatf("%s in self-refresh", op.name()));
    end
    if (op == LMC_ROW_PDX && power_state != STATE_POWERDOWN) begin
      violation("PDX outside power-down");
    end
    if (op == LMC_ROW_SRX && power_state != STATE_SELFREFRESH) begin
      violation("SRX outside self-refresh");
    end
    if (op != LMC_ROW_PDX && op != LMC_ROW_SRX) begin
      check_common(first, last);
    end else if (phy_retrain_ack) begin
      violation($sformatf("%s while retraining is acknowledged", op.name()));
    end
    if (op != LMC_ROW_SRX) begin
      check_sre_refresh(first, last, op == LMC_ROW_REFPB || op == LMC_ROW_REFAB, op.name());
    end

    case (op)
      LMC_ROW_ACT: begin
        for (int unsigned l = first; l <= last; l++) begin
          if (bank_open[l][bank]) begin
            violation($sformatf("ACT to open bank %0d of layer %0d", bank, l));
          end
          need(bank_act[l][bank], ts().t_rc, "ACT after ACT same bank (tRC)");
          need(bank_pre[l][bank], ts().t_rp, "ACT after PRE same bank (tRP)");
          if (bank_close_at[l][bank] != NEVER) begin
            need(bank_close_at[l][bank], ts().t_rp, "ACT after auto-precharge (tRP)");
          end
          need(bank_refpb[l][bank], ts().t_rfcpb, "ACT after REFPB same bank (tRFCpb)");
          check_actref(l, bank, "ACT");
          bank_open[l][bank] = 1'b1;
          bank_row[l][bank]  = phy_row_addr[port];
          bank_act[l][bank]  = cyc;
          note_actref(l, bank);
        end
      end

      LMC_ROW_PRE: begin
        for (int unsigned l = first; l <= last; l++) begin
          if (!bank_open[l][bank]) begin
            violation($sformatf("PRE to closed bank %0d of layer %0d", bank, l));
          end
          check_pre_bank(l, bank, "PRE");
          bank_open[l][bank] = 1'b0;
          bank_pre[l][bank]  = cyc;
        end
      end

      // A bank closed by auto-precharge counts as open until its precharge at tp. A precharged bank
      // ignores PREA, so it starts no tRP there.
      LMC_ROW_PREA: begin
        for (int unsigned l = first; l <= last; l++) begin
          for (int b = 0; b < BANKS; b++) begin
            if (bank_open[l][b]) begin
              check_pre_bank(l, b, "PREA");
              bank_open[l][b] = 1'b0;
              bank_pre[l][b]  = cyc;
            end else if (bank_close_at[l][b] != NEVER && cyc < bank_close_at[l][b]) begin
              violation($sformatf("PREA to layer %0d inside the auto-precharge of bank %0d: tp in cycle %0d, %0d cycles later",
                                  l, b, bank_close_at[l][b], bank_close_at[l][b] - cyc));
            end
          end
        end
      end

      LMC_ROW_REFPB: begin
        for (int unsigned l = first; l <= last; l++) begin
          if (bank_open[l][bank]) begin
            violation($sformatf("REFPB to open bank %0d of layer %0d", bank, l));
          end
          if (bank != layer_pointer[l]) begin
            violation($sformatf("REFPB to bank %0d of layer %0d, pointer at %0d", bank, l, layer_pointer[l]));
          end
          need(bank_pre[l][bank], ts().t_rp, "REFPB after PRE (tRP)");
          if (bank_close_at[l][bank] != NEVER) begin
            need(bank_close_at[l][bank], ts().t_rp, "REFPB after auto-precharge (tRP)");
          end
          need(bank_refpb[l][bank], ts().t_rfcpb, "REFPB after REFPB same bank (tRFCpb)");
          check_actref(l, bank, "REFPB");
          bank_refpb[l][bank] = cyc;
          note_actref(l, bank);
          layer_pointer[l] = (layer_pointer[l] + 1) % BANKS;
          if (!cfg_all_bank) begin
            debt[l]--;
          end
        end
        chan_last_ref_end = cyc + ts().t_rfcpb;
      end

      LMC_ROW_REFAB: begin
        check_all_precharged(first, last, "REFAB");
        for (int unsigned l = first; l <= last; l++) begin
          layer_refab[l] = cyc;
          if (cfg_all_bank) begin
            debt[l]--;
          end
        end
        chan_last_ref_end = cyc + ts().t_rfcab;
        if (!debt_started && phy_row_all_layers[port]) begin
          debt_started     = 1'b1;
          debt_start_cycle = cyc;
          for (int l = 0; l < LAYERS; l++) begin
            debt[l]          = 0;
            debt_timer[l]    = 0;
            debt_interval[l] = refresh_interval_now();
          end
        end
      end

      LMC_ROW_MRW: begin
        check_all_precharged(0, scope_layers() - 1, "MRW");
        chan_mrw = cyc;
      end

      LMC_ROW_PDE: begin
        need(chan_last_rd_end, 1, "PDE after RD (RL+D+1)");
        need(chan_last_wr_end, 1, "PDE after WR (WL+D+1)");
        need(chan_last_ref_end, 0, "PDE after refresh (tRFC)");
        power_state = STATE_POWERDOWN;
        chan_pde    = cyc;
      end

      LMC_ROW_PDX: begin
        need(chan_pde, ts().t_cke, "PDX after PDE (tCKE)");
        power_state = STATE_ACTIVE;
        chan_pdx    = cyc;
      end

      LMC_ROW_SRE: begin
        check_all_precharged(0, scope_layers() - 1, "SRE");
        need(chan_last_rd_end, 1, "SRE after RD (RL+D+1)");
        need(chan_last_wr_end, 1, "SRE after WR (WL+D+1)");
        need(chan_last_ref_end, 0, "SRE after refresh (tRFC)");
        power_state = STATE_SELFREFRESH;
        chan_sre    = cyc;

        // Skip a debt that rose in the last two cycles, because the controller may see it late
        for (int l = 0; l < int'(scope_layers()); l++) begin
          sre_forced[l] = cfg_refresh_enable && debt[l] >= 5 && debt_timer[l] >= 2 && !debt_slack[l];
        end
        if (cfg_pending_set >= 0 && cfg_timing[cfg_pending_set].half_rate == rate_half) begin
          switch_now();
        end
      end

      LMC_ROW_SRX: begin
        if (cfg_pending_set >= 0) begin
          violation($sformatf("SRX before timing set %0d became active", cfg_pending_set));
          switch_now();
        end
        need(chan_sre, ts().t_ckesr, "SRX after SRE (tCKESR)");
        if (rate_ack_r) begin
          violation("SRX while the rate acknowledge is high");
        end
        power_state = STATE_ACTIVE;
        chan_srx    = cyc;

        // Check frames strictly from SRX against the last frame start seen in self-refresh
        if (frame_sr_anchor) begin
          frame_resync = 1'b0;
          rate_changed = 1'b0;
        end
        frame_sr_anchor = 1'b0;
      end

      default: begin
      end
    endcase
  endfunction

  // Apply the announced timing set
  function automatic void switch_now();
    cfg_set         = int'(cfg_pending_set);
    cfg_pending_set = -1;
    frame_resync    = 1'b1;
  endfunction

  // Frame position of a cycle, counted from the last frame start
  function automatic int unsigned frame_position(input longint at);
    longint distance;
    distance = at - frame_anchor;
    return int'(distance % longint'(frame_cycles()));
  endfunction

  // Place the beats of one burst, returning 0 when no legal first slot exists
  function automatic bit place_burst(input longint start_cycle, input int unsigned layer,
                                     input int unsigned group, output longint slots [4]);
    int unsigned b_per_cycle;
    int unsigned position;
    int          first_lane;
    b_per_cycle = beats_per_cycle();
    position    = frame_position(start_cycle);
    first_lane  = -1;
    for (int lane = int'(b_per_cycle) - 1; lane >= 0; lane--) begin
      int unsigned slot;
      slot = position * b_per_cycle + lane;
      if (cfg_merged) begin
        if ((slot % 4) == 0 && (cfg_layers != 8 || slot == 4 * group)) begin
          first_lane = lane;
        end
      end else if ((slot % cfg_layers) == layer) begin
        first_lane = lane;
      end
    end
    if (first_lane < 0) begin
      return 1'b0;
    end
    for (int beat = 0; beat < 4; beat++) begin
      longint global;
      global = start_cycle * b_per_cycle + first_lane + (cfg_merged ? beat : beat * cfg_layers);
      slots[beat] = global;
    end
    return 1'b1;
  endfunction

  function automatic int unsigned layer_of_slot(input longint global);
    longint at;
    int unsigned slot;
    at   = global / beats_per_cycle();
    slot = frame_position(at) * beats_per_cycle() + int'(global % beats_per_cycle());
    return slot % cfg_layers;
  endfunction

  // One column command
  function automatic void column_command();
    int unsigned first;
    int unsigned last;
    int unsigned bank;
    int unsigned group;
    int unsigned latency;
    longint      slots [4];
    bit          write;
    write = phy_col_write;
    bank  = phy_col_bank;
    group = bank / 4;
    scope_of(1'b0, phy_col_layer, first, last);
    if (write) begin
      stat_writes++;
    end else begin
      stat_reads++;
    end

    if (power_state != STATE_ACTIVE) begin
      violation("column command in a power state");
    end
    if (!frame_locked) begin
      violation("column command before the first frame start");
      return;
    end
    if (!cfg_merged && phy_col_layer >= cfg_layers) begin
      violation($sformatf("column command to layer %0d beyond the layer count", phy_col_layer));
      return;
    end
    if (cfg_merged && phy_col_layer != 0) begin
      violation("merged column command with a non-zero layer");
    end
    if (cfg_merged && cfg_layers == 8 && phy_col_layer_group != phy_col_addr[0]) begin
      violation("layer group differs from column bit 0");
    end
    if ((!cfg_merged || cfg_layers != 8) && phy_col_layer_group) begin
      violation("layer group set outside eight merged layers");
    end
    check_common(first, last);
    check_sre_refresh(first, last, 1'b0, write ? "WR" : "RD");

    // Bank state and timing
    if (!bank_open[first][bank]) begin
      violation($sformatf("%s to closed bank %0d of layer %0d", write ? "WR" : "RD", bank, first));
      return;
    end
    need(bank_act[first][bank], ts().t_rcd, "column after ACT (tRCD)");
    if (cfg_merged) begin
      for (int g = 0; g < 4; g++) begin
        if (write) begin
          need(layer_wr_group[first][g], (g == int'(group)) ? ts().t_ccd_l : ts().t_ccd_s, "WR after WR (tCCD)");
        end else begin
          need(layer_rd_group[first][g], (g == int'(group)) ? ts().t_ccd_l : ts().t_ccd_s, "RD after RD (tCCD)");
        end
      end
    end
    if (!write) begin
      for (int g = 0; g < 4; g++) begin
        need(layer_wr_group[first][g], ts().wl + burst_span() +
             ((g == int'(group)) ? ts().t_wtr_l : ts().t_wtr_s), "RD after WR (WL+D+tWTR)");
      end
    end

    // Place the burst in its slots
    latency = write ? ts().wl : ts().rl;
    if (!place_burst(cyc + latency, phy_col_layer, phy_col_layer_group, slots)) begin
      violation($sformatf("%s to layer %0d group %0d has no slot in cycle %0d", write ? "WR" : "RD",
                          phy_col_layer, phy_col_layer_group, cyc + latency));
      return;
    end
    if (write) begin
      write_record_t record;
      record.cycle = cyc;
      record.layer = first;
      record.bank  = bank;
      record.row   = bank_row[first][bank];
      record.col   = phy_col_addr;
      record.words = '0;
      write_log.push_back(record);
      if (write_log.size() > 4096) begin
        void'(write_log.pop_front());
        write_log_base++;
      end
    end
    // Keep the two directions in command order on the bus
    begin
      longint first_slot;
      longint last_slot;
      first_slot = slots[0];
      last_slot  = slots[0];
      for (int beat = 1; beat < 4; beat++) begin
        if (slots[beat] < first_slot) first_slot = slots[beat];
        if (slots[beat] > last_slot) last_slot = slots[beat];
      end
      if (first_slot - dir_last_slot[!write] <= longint'(write ? ts().gap_rw : ts().gap_wr)) begin
        violation($sformatf("%s burst from slot %0d not beyond the gap after the earlier %s burst ending in slot %0d",
                            write ? "write" : "read", first_slot, write ? "read" : "write", dir_last_slot[!write]));
      end
      if (last_slot > dir_last_slot[write]) dir_last_slot[write] = last_slot;
    end
    for (int beat = 0; beat < 4; beat++) begin
      beat_slot_t owner;
      int         gap;
      if (slot_owner.exists(slots[beat])) begin
        violation($sformatf("slot %0d already owned", slots[beat]));
        continue;
      end
      gap = write ? ts().gap_rw : ts().gap_wr;
      for (int distance = 1; distance <= gap; distance++) begin
        if (slot_dir.exists(slots[beat] - distance) && slot_dir[slots[beat] - distance] != write) begin
          violation($sformatf("%s beat within the direction gap after slot %0d", write ? "write" : "read",
                              slots[beat] - distance));
        end
      end
      gap = write ? ts().gap_wr : ts().gap_rw;
      for (int distance = 1; distance <= gap; distance++) begin
        if (slot_dir.exists(slots[beat] + distance) && slot_dir[slots[beat] + distance] != write) begin
          violation($sformatf("%s beat within the direction gap before slot %0d", write ? "write" : "read",
                              slots[beat] + distance));
        end
      end
      owner.write = write;
      owner.layer = layer_of_slot(slots[beat]);
      owner.bank  = bank;
      owner.row   = bank_row[first][bank];
      owner.col   = phy_col_addr;
      owner.beat  = beat;
      owner.drop  = !write && drop_next_beat == beat;
      owner.record = write ? int'(write_log_base + write_log.size() - 1) : -1;
      slot_owner[slots[beat]] = owner;
      slot_dir[slots[beat]]   = write;
    end
    if (!write) begin
      drop_next_beat = -1;
    end

    // Record the access
    if (write) begin
      bank_wr[first][bank]         = cyc;
      layer_wr_group[first][group] = cyc;
      chan_last_wr_end             = cyc + ts().wl + burst_span();
    end else begin
      bank_rd[first][bank]         = cyc;
      layer_rd_group[first][group] = cyc;
      chan_last_rd_end             = cyc + ts().rl + burst_span();
    end
    if (phy_col_auto_pre) begin
      longint close_at;
      close_at = write ? cyc + ts().wl + burst_span() + ts().t_wr : cyc + ts().t_rtp;
      if (close_at < bank_act[first][bank] + ts().t_ras) begin
        close_at = bank_act[first][bank] + ts().t_ras;
      end
      bank_open[first][bank]     = 1'b0;
      bank_close_at[first][bank] = close_at;
      bank_pre[first][bank]      = NEVER;
    end
  endfunction

  // Write beats presented this cycle
  function automatic void collect_write_beats();
    int unsigned b_per_cycle;
    b_per_cycle = beats_per_cycle();
    for (int lane = 0; lane < LMC_LANES; lane++) begin
      longint global;
      bit     expected;
      global   = cyc * b_per_cycle + lane;
      expected = lane < int'(b_per_cycle) && slot_owner.exists(global) && slot_owner[global].write;
      if (phy_wr_valid[lane] && !expected) begin
        violation($sformatf("write beat in lane %0d with no owner", lane));
      end else if (!phy_wr_valid[lane] && expected) begin
        violation($sformatf("write beat missing in lane %0d", lane));
      end else if (expected) begin
        beat_slot_t owner;
        longint     key;
        beat_word_t old_value;
        beat_word_t new_value;
        owner     = slot_owner[global];
        key       = storage_key(owner.layer, owner.bank, owner.row, owner.col, owner.beat);
        old_value = storage.exists(key) ? storage[key] : '0;
        new_value = old_value;
        for (int word = 0; word < 2; word++) begin
          if (!phy_wr_mask[lane][word]) begin
            logic [7:0] syndrome;
            new_value[word*64 +: 64]       = phy_wr_data[lane][word*64 +: 64];
            new_value[128 + word*8 +: 8]   = phy_wr_check[lane][word*8 +: 8];

            // Accept a codeword or a poisoned word only
            syndrome = phy_wr_check[lane][word*8 +: 8] ^ ecc_check_bits(phy_wr_data[lane][word*64 +: 64]);
            if (syndrome != '0 && syndrome != ECC_POISON) begin
              violation($sformatf("write beat %0d word %0d to layer %0d bank %0d row %0d col %0d carries check bits 0x%02h, its data needs 0x%02h",
                                  owner.beat, word, owner.layer, owner.bank, owner.row, owner.col,
                                  phy_wr_check[lane][word*8 +: 8], ecc_check_bits(phy_wr_data[lane][word*64 +: 64])));
            end
          end
        end
        storage[key] = new_value;
        if (owner.record >= write_log_base && owner.record < write_log_base + write_log.size()) begin
          for (int word = 0; word < 2; word++) begin
            if (!phy_wr_mask[lane][word]) begin
              write_log[owner.record - write_log_base].words[2 * owner.beat + word] = 1'b1;
            end
          end
        end
      end
    end
  endfunction

  // Count slot use this cycle
  function automatic void count_slots();
    int unsigned b_per_cycle;
    if (!frame_locked) begin
      return;
    end
    b_per_cycle = beats_per_cycle();
    for (int lane = 0; lane < int'(b_per_cycle); lane++) begin
      longint      global;
      int unsigned layer;
      global = cyc * b_per_cycle + lane;
      layer  = layer_of_slot(global);
      stat_total_slots[layer]++;
      if (slot_owner.exists(global)) begin
        stat_data_slots[layer]++;
      end
    end
  endfunction

  // Drop slot records that lie far in the past
  function automatic void prune_slots();
    longint horizon;
    longint stale [$];
    horizon = (cyc - 64) * beats_per_cycle();
    foreach (slot_owner[global]) begin
      if (global < horizon) begin
        stale.push_back(global);
      end
    end
    foreach (stale[index]) begin
      slot_owner.delete(stale[index]);
      slot_dir.delete(stale[index]);
    end
  endfunction

  // Refresh interval for the rate and mode in force now
  function automatic int unsigned refresh_interval_now();
    int unsigned shift;
    shift = (phy_temp_rate == 2'd0) ? 0 : (phy_temp_rate == 2'd1) ? 1 : 2;
    return cfg_all_bank ? (ts().t_refi >> shift) : (ts().t_refi / BANKS) >> shift;
  endfunction

  // Report a debt beyond its limit once it can no longer be dropped by a commit that stops the timers
  function automatic void judge_excess();
    for (int l = 0; l < int'(scope_layers()); l++) begin
      if (excess_start[l] != NEVER && !excess_judged[l] && cyc - excess_start[l] >= COMMIT_DOUBT) begin
        violation($sformatf("refresh debt of layer %0d at %0d from cycle %0d", l, excess_debt[l], excess_start[l]));
        excess_judged[l] = 1'b1;
      end
    end
  endfunction

  // Note a debt beyond its limit, and report it again when it moves further
  function automatic void note_excess(input int unsigned l);
    if (excess_start[l] == NEVER) begin
      excess_start[l]  = cyc;
      excess_debt[l]   = debt[l];
      excess_judged[l] = 1'b0;
    end else if ((debt[l] > 0) ? debt[l] > excess_debt[l] : debt[l] < excess_debt[l]) begin
      excess_debt[l] = debt[l];
      if (excess_judged[l]) begin
        violation($sformatf("refresh debt of layer %0d at %0d from cycle %0d", l, debt[l], cyc));
      end
    end
  endfunction

  // Refresh debt accounting, with the rate sampled when each interval starts
  //
  // A debt beyond its limit is reported a few cycles after it began, because a commit that stops the
  // timers reaches the model that much later than the controller.
  function automatic void advance_debt();
    judge_excess();

    // The timers start counting in the cycle after the initial REFAB
    if (!debt_started || cyc == debt_start_cycle || !cfg_refresh_enable || power_state == STATE_SELFREFRESH) begin
      return;
    end
    for (int l = 0; l < int'(scope_layers()); l++) begin
      debt_timer[l]++;
      if (debt_timer[l] >= debt_interval[l]) begin
        debt_timer[l]    = 0;
        debt_interval[l] = refresh_interval_now();
        debt[l]++;
        if (debt_slack[l] > 0) begin
          debt_slack[l]--;
        end
      end
      if (debt[l] > debt_max_seen) begin
        debt_max_seen = debt[l];
      end
      if (debt[l] < debt_min_seen) begin
        debt_min_seen = debt[l];
      end
      if (cfg_check_refresh && (debt[l] > 8 + int'(debt_slack[l] != 0) || debt[l] < -8 - int'(debt_slack[l] != 0))) begin
        note_excess(l);
      end else if (excess_judged[l]) begin
        excess_start[l]  = NEVER;
        excess_judged[l] = 1'b0;
      end
    end
  endfunction

  // Training requested by the PHY: the stack must be quiet when it is handed over
  function automatic void check_retrain();
    if (phy_retrain_ack && !retrain_ack_seen) begin
      retrain_grants++;
      if (!retrain_req_r) begin
        violation("retrain acknowledge without a request");
      end
      if (power_state != STATE_ACTIVE) begin
        violation("retrain acknowledge in a power state");
      end

      // The stack is handed over only once its last power-down or self-refresh exit has completed
      need(chan_pdx, ts().t_xp, "retrain acknowledge after PDX (tXP)");
      need(chan_srx, ts().t_xs, "retrain acknowledge after SRX (tXS)");
      for (int l = 0; l < int'(scope_layers()); l++) begin
        for (int b = 0; b < BANKS; b++) begin
          if (bank_open[l][b] || (bank_close_at[l][b] != NEVER && bank_close_at[l][b] > cyc)) begin
            violation($sformatf("retrain acknowledge with layer %0d bank %0d open", l, b));
          end
        end

        // A tick in the last three cycles may not have reached the acknowledge yet
        if (debt_started && cfg_refresh_enable && debt[l] > 0 && !(debt[l] == 1 && debt_timer[l] < 3)) begin
          violation($sformatf("retrain acknowledge with refresh debt %0d on layer %0d", debt[l], l));
        end
      end
      foreach (slot_owner[global]) begin
        if (global >= cyc * beats_per_cycle()) begin
          violation($sformatf("retrain acknowledge with a burst beat still to come in slot %0d", global));
          break;
        end
      end
    end
    if (retrain_ack_seen && !phy_retrain_ack && retrain_req_r && !retrain_done_seen && !retrain_done_before) begin
      violation("retrain acknowledge dropped before training finished");
    end

    // The controller registers the done pulse, so the acknowledge falls in the second cycle after it
    if (retrain_done_before && phy_retrain_ack) begin
      violation("retrain acknowledge still high in the second cycle after training finished");
    end
    retrain_ack_seen    = phy_retrain_ack;
    retrain_done_before = retrain_done_seen;
    retrain_done_seen   = phy_retrain_done;
  endfunction

  // Frame start tracking
  function automatic void track_frames();
    // Follow every frame start in self-refresh, because the controller takes the new set up to two cycles
    // after the rate acknowledge and no beat is on the bus until SRX
    if (power_state == STATE_SELFREFRESH && frame_locked && (frame_resync || rate_changed)) begin
      if (phy_frame_start) begin
        frame_anchor    = cyc;
        frame_sr_anchor = 1'b1;
      end
      return;
    end
    if (phy_frame_start) begin
      if (!frame_locked || frame_resync || rate_changed) begin
        frame_locked = 1'b1;
        frame_resync = 1'b0;
        rate_changed = 1'b0;
        frame_anchor = cyc;
      end else if (frame_position(cyc) != 0) begin
        violation($sformatf("frame start at frame cycle %0d", frame_position(cyc)));
      end
    end else if (frame_locked && !frame_resync && !rate_changed && frame_position(cyc) == 0) begin
      violation("frame start missing");
    end
  endfunction

  // Read beats for the next cycle
  function automatic void drive_read_beats(input longint at);
    int unsigned b_per_cycle;
    b_per_cycle  = beats_per_cycle();
    rd_valid_r = '0;
    rd_data_r  = '0;
    rd_check_r = '0;
    for (int lane = 0; lane < int'(b_per_cycle); lane++) begin
      longint global;
      global = at * b_per_cycle + lane;
      if (slot_owner.exists(global) && !slot_owner[global].write && !slot_owner[global].drop) begin
        beat_slot_t owner;
        beat_word_t value;
        owner = slot_owner[global];
        value = peek(owner.layer, owner.bank, owner.row, owner.col, owner.beat);
        rd_valid_r[lane] = 1'b1;
        rd_data_r[lane]  = value[127:0];
        rd_check_r[lane] = value[143:128];
      end
    end
    for (int index = spurious_at.size() - 1; index >= 0; index--) begin
      if (spurious_at[index] == at) begin
        rd_valid_r[spurious_lane[index]] = 1'b1;
        rd_data_r[spurious_lane[index]]  = {$urandom(), $urandom(), $urandom(), $urandom()};
        rd_check_r[spurious_lane[index]] = 16'($urandom());
        spurious_at.delete(index);
        spurious_lane.delete(index);
      end
    end
  endfunction

  // PHY handshakes
  function automatic void handshakes();
    // Power-up
    if (init_count < INIT_DELAY) begin
      init_count++;
    end
    init_done_r = init_count >= INIT_DELAY;

    // Training at initialization
    train_done_r = 1'b0;
    if (phy_train_req && !train_req_seen && !train_busy && !train_ack_r) begin
      train_busy  = 1'b1;
      train_count = 0;
    end
    if (train_busy) begin
      train_count++;
      train_ack_r = 1'b1;
      if (train_count >= TRAIN_DELAY) begin
        train_ack_r  = 1'b0;
        train_done_r = 1'b1;
        train_busy     = 1'b0;
      end
    end

    train_req_seen = phy_train_req;

    // Training asked by the PHY
    retrain_done_r = 1'b0;
    if (retrain_wanted && !retrain_req_r) begin
      retrain_req_r = 1'b1;
      retrain_wanted  = 1'b0;
      retrain_count   = 0;
    end
    if (retrain_req_r && phy_retrain_ack) begin
      retrain_count++;
      if (retrain_count >= RETRAIN_DELAY) begin
        retrain_done_r = 1'b1;
        retrain_req_r  = 1'b0;
      end
    end

    // Rate change
    if (phy_rate_req && !rate_busy && !rate_ack_r) begin
      if (power_state != STATE_SELFREFRESH) begin
        violation("rate change requested outside self-refresh");
      end
      rate_busy  = 1'b1;
      rate_count = 0;
    end
    if (rate_busy) begin
      rate_count++;
      if (rate_count >= RATE_DELAY) begin
        rate_busy    = 1'b0;
        rate_ack_r = 1'b1;
        if (cfg_pending_set >= 0 && phy_rate_half != cfg_timing[cfg_pending_set].half_rate) begin
          violation($sformatf("rate change to half rate %0d for timing set %0d", phy_rate_half, cfg_pending_set));
        end
        rate_half    = phy_rate_half;
        rate_changed = 1'b1;
        slot_owner.delete();
        slot_dir.delete();
        dir_last_slot = '{NEVER, NEVER};
        if (cfg_pending_set >= 0) begin
          switch_now();
        end
      end
    end else if (!phy_rate_req) begin
      rate_ack_r = 1'b0;
    end
  endfunction

  // Per-cycle behaviour
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_state();
      init_count     = 0;
      init_done_r    = 1'b0;
      train_ack_r    = 1'b0;
      train_done_r   = 1'b0;
      retrain_req_r  = 1'b0;
      retrain_done_r = 1'b0;
      rate_ack_r     = 1'b0;
      rd_valid_r     = '0;
      rd_data_r      = '0;
      rd_check_r     = '0;
    end else begin
      settle_auto_precharge();
      track_frames();
      collect_write_beats();
      count_slots();
      if (phy_row_valid[0] && phy_row_valid[1] && !cfg_merged &&
          phy_row_layer[0] == phy_row_layer[1]) begin
        violation("two row commands to one layer in one cycle");
      end
      for (int port = 0; port < 2; port++) begin
        if (phy_row_valid[port]) begin
          row_command(port);
        end
      end
      if (phy_col_valid) begin
        column_command();
      end
      advance_debt();
      check_retrain();
      handshakes();
      if ((cyc % 256) == 0) begin
        prune_slots();
      end
      cyc++;
      drive_read_beats(cyc);
    end
    phy_init_done    <= init_done_r;
    phy_train_ack    <= train_ack_r;
    phy_train_done   <= train_done_r;
    phy_retrain_req  <= retrain_req_r;
    phy_retrain_done <= retrain_done_r;
    phy_rate_ack     <= rate_ack_r;
    phy_rd_valid     <= rd_valid_r;
    phy_rd_data      <= rd_data_r;
    phy_rd_check     <= rd_check_r;
  end

endmodule
