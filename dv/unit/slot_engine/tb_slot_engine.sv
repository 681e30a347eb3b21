// Data-slot engine unit testbench

module tb_slot_engine;
  import lmc_pkg::*;

  localparam longint unsigned SEED = 64'h510D_E261_4E00_0001;
  localparam longint WINDOW = 1024;
  localparam longint NONE = -1_000_000;
  localparam int EVENT_DEADLINE = 64;
  localparam int WATCHDOG_CYCLES = 3_000_000;

  // Read bursts the engine tracks at once, which also limits read admission
  localparam int READ_TRACK = 32;

  localparam byte DIR_NONE = 0;
  localparam byte DIR_READ = 1;
  localparam byte DIR_WRITE = 2;

  typedef longint slots_t[4];

  // Random numbers and reference ECC

  longint unsigned rng_state = SEED;

  function automatic longint unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int pick(input int range);
    return int'(next_random() % 64'(range));
  endfunction

  function automatic bit chance(input int percent);
    return pick(100) < percent;
  endfunction

  logic [7:0] reference_columns [64];

  // Build the Hsiao columns: weight 3 ascending, then the first weight-5 values
  task automatic build_reference();
    int filled = 0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int value = 0; value < 256 && filled < 64; value++) begin
        int count = 0;
        for (int position = 0; position < 8; position++) begin
          count += (value >> position) & 1;
        end
        if (count == weight) begin
          reference_columns[filled] = 8'(value);
          filled++;
        end
      end
    end
  endtask

  function automatic logic [7:0] reference_check(input logic [63:0] data);
    logic [7:0] check = '0;
    for (int position = 0; position < 64; position++) begin
      if (data[position]) begin
        check ^= reference_columns[position];
      end
    end
    return check;
  endfunction

  // Slot ownership model, written from the slot rules alone

  class slot_model;
    int     layers;
    int     beats;
    int     frame_slots;
    bit     merged;
    int     rl;
    int     wl;
    int     gap_rw;
    int     gap_wr;
    int     origin;
    byte    dir_at_slot [WINDOW];
    longint tag_at_slot [WINDOW];
    longint last_read;
    longint last_write;
    longint last_layer [8];

    function void configure(int layers_in, bit half, bit merged_in, int rl_in, int wl_in,
                            int gap_rw_in, int gap_wr_in, int origin_in);
      layers      = layers_in;
      beats       = half ? 2 : 4;
      frame_slots = (layers > 4) ? layers : 4;
      merged      = merged_in;
      rl          = rl_in;
      wl          = wl_in;
      gap_rw      = gap_rw_in;
      gap_wr      = gap_wr_in;
      origin      = origin_in;
      last_read   = NONE;
      last_write  = NONE;
      foreach (last_layer[layer]) last_layer[layer] = NONE;
      foreach (dir_at_slot[index]) begin
        dir_at_slot[index] = DIR_NONE;
        tag_at_slot[index] = -1;
      end
    endfunction

    function longint slot_of(int cycle, int lane);
      return longint'(cycle - origin) * longint'(beats) + longint'(lane);
    endfunction

    function int cycle_of(longint slot);
      return origin + int'(slot / longint'(beats));
    endfunction

    function int owner(longint slot);
      return int'(slot % longint'(layers));
    endfunction

    function bit frame_start(int cycle);
      return ((longint'(cycle - origin) * longint'(beats)) % longint'(frame_slots)) == 0;
    endfunction

    function int indices();
      return merged ? ((layers == 8) ? 2 : 1) : layers;
    endfunction

    // First slot and beat slots of a burst issued in a cycle
    function bit place(int issue, bit write, int index, output slots_t slot);
      int     land;
      longint first;
      land  = issue + (write ? wl : rl);
      first = -1;
      for (int lane = beats - 1; lane >= 0; lane--) begin
        longint candidate = slot_of(land, lane);
        longint in_frame  = candidate % longint'(frame_slots);
        if (merged) begin
          if ((in_frame % 4 == 0) && ((layers != 8) || (in_frame == 4 * longint'(index)))) begin
            first = candidate;
          end
        end else begin
          if (owner(candidate) == index) first = candidate;
        end
      end
      for (int beat = 0; beat < 4; beat++) begin
        slot[beat] = first + longint'(beat * (merged ? 1 : layers));
      end
      return first >= 0;
    endfunction

    function byte dir_of(longint slot);
      int index = int'(slot % WINDOW);
      return (tag_at_slot[index] == slot) ? dir_at_slot[index] : DIR_NONE;
    endfunction

    // Exact legality: slots free and no gap broken in either order
    function bit legal(int issue, bit write, int index);
      slots_t slot;
      byte    other;
      int     gap_before;
      int     gap_after;
      if (!place(issue, write, index, slot)) return 0;
      other  = write ? DIR_READ : DIR_WRITE;
      gap_before = write ? gap_rw : gap_wr;
      gap_after  = write ? gap_wr : gap_rw;
      for (int beat = 0; beat < 4; beat++) begin
        if (dir_of(slot[beat]) != DIR_NONE) return 0;
        for (int distance = 1; distance <= gap_before; distance++) begin
          if (dir_of(slot[beat] - longint'(distance)) == other) return 0;
        end
        for (int distance = 1; distance <= gap_after; distance++) begin
          if (dir_of(slot[beat] + longint'(distance)) == other) return 0;
        end
      end
      return 1;
    endfunction

    // Admission rule with absolute slots. The first beat must lie beyond the
    // other direction's latest beat plus its gap, and beyond its layer's latest
    // beat.
    function bit rule(int issue, bit write, int index);
      slots_t slot;
      if (!place(issue, write, index, slot)) return 0;
      if (write) begin
        if ((last_read != NONE) && (slot[0] <= last_read + longint'(gap_rw))) return 0;
      end else begin
        if ((last_write != NONE) && (slot[0] <= last_write + longint'(gap_wr))) return 0;
      end
      if (!merged && (last_layer[index] != NONE) && (slot[0] <= last_layer[index])) return 0;
      return 1;
    endfunction

    function void book(bit write, int index, slots_t slot);
      for (int beat = 0; beat < 4; beat++) begin
        dir_at_slot[int'(slot[beat] % WINDOW)] = write ? DIR_WRITE : DIR_READ;
        tag_at_slot[int'(slot[beat] % WINDOW)] = slot[beat];
      end
      if (write) begin
        if (slot[3] > last_write) last_write = slot[3];
      end else begin
        if (slot[3] > last_read) last_read = slot[3];
      end
      if (!merged && slot[3] > last_layer[index]) last_layer[index] = slot[3];
    endfunction
  endclass

  // Scoreboard records

  typedef struct {
    bit                    valid;
    logic [1:0]            mask;
    logic [15:0]           check;
    logic [127:0]          data;
  } expected_beat_t;

  typedef struct {
    lmc_ret_tag_t          tag;
    logic [511:0]          data;
    logic [7:0]            data_known;
    logic [7:0]            corrected;
    logic [7:0]            uncorrectable;
    logic [7:0]            poisoned;
    bit                    phy_error;
    lmc_dram_addr_t        addr;
    int                    issue;
  } expected_cpl_t;

  typedef struct {
    lmc_err_event_t        event_value;
    int                    deadline;
  } expected_event_t;

  typedef struct {
    int                    issue;
    int                    done;
  } read_life_t;

  // DUT

  logic                                    clk;
  logic                                    rst_n = 1'b0;
  lmc_cfg_t                                cfg;
  logic                                    regs_init_start;
  lmc_cmd_issue_t                          sched_all_cmd;
  logic [LMC_BANKS_MAX-1:0][LMC_ROW_W-1:0] bank_all_open_row;
  logic [LMC_LAYERS_MAX-1:0]               slot_sched_rd_ok;
  logic [LMC_LAYERS_MAX-1:0]               slot_sched_wr_ok;
  lmc_wr_line_t                            queue_slot_wline;
  logic                                    queue_slot_rtag_valid;
  lmc_ret_tag_t                            queue_slot_rtag;
  lmc_beat_t [LMC_LANES-1:0]               slot_phy_wr_beat;
  lmc_beat_t [LMC_LANES-1:0]               phy_slot_rd_beat;
  logic                                    slot_phy_frame_start;
  lmc_rd_cpl_t                             slot_all_cpl;
  lmc_rd_cpl_t                             slot_host_early_cpl;
  logic                                    slot_host_early_next_valid;
  lmc_ret_tag_t                            slot_host_early_next_tag;
  lmc_dram_addr_t                          slot_scrub_addr;
  lmc_err_event_t                          slot_regs_err;
  logic [LMC_LAYERS_MAX-1:0][2:0]          slot_regs_data_slots;
  logic [2:0]                              slot_regs_total_slots;

  lmc_slot_engine u_dut (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .cfg                        (cfg),
    .regs_init_start            (regs_init_start),
    .sched_all_cmd              (sched_all_cmd),
    .bank_all_open_row          (bank_all_open_row),
    .slot_sched_rd_ok           (slot_sched_rd_ok),
    .slot_sched_wr_ok           (slot_sched_wr_ok),
    .queue_slot_wline           (queue_slot_wline),
    .queue_slot_rtag_valid      (queue_slot_rtag_valid),
    .queue_slot_rtag            (queue_slot_rtag),
    .slot_phy_wr_beat           (slot_phy_wr_beat),
    .phy_slot_rd_beat           (phy_slot_rd_beat),
    .slot_phy_frame_start       (slot_phy_frame_start),
    .slot_all_cpl               (slot_all_cpl),
    .slot_host_early_cpl        (slot_host_early_cpl),
    .slot_host_early_next_valid (slot_host_early_next_valid),
    .slot_host_early_next_tag   (slot_host_early_next_tag),
    .slot_scrub_addr            (slot_scrub_addr),
    .slot_regs_err              (slot_regs_err),
    .slot_regs_data_slots       (slot_regs_data_slots),
    .slot_regs_total_slots      (slot_regs_total_slots)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Test state

  slot_model       model = new();
  int              cycle;
  int              init_start_cycle;
  int              total_cycles;
  int              errors;
  longint          checks;

  // Traffic knobs
  int              issue_percent;
  int              switch_percent;
  int              corrected_percent;
  int              double_percent;
  int              poison_percent;
  int              missing_percent;
  int              spurious_percent;
  bit              traffic_on;
  bit              prefer_write;
  bit              check_rule;
  int              storm_cycles;
  int              rule_settle;

  // Directed hooks
  bit              spurious_before_next_read;
  int              missing_next_read_beat;
  int              forced_index;
  int              forced_dir;
  int              forced_legal;

  // Scoreboard contents
  lmc_cmd_issue_t  planned_cmd;
  bit              wline_due;
  lmc_wr_line_t    wline_next;
  bit              rtag_due;
  lmc_ret_tag_t    rtag_next;
  expected_beat_t  expected_write [int];
  lmc_beat_t       drive_read [int];
  expected_cpl_t   expected_done [int];
  expected_event_t expected_events [$];
  read_life_t      reads_in_flight [$];
  bit              slot_used [int];
  slots_t          booked_slot;
  int              booked_cycle;
  bit              cfg_change;
  lmc_cfg_t        cfg_next;

  // Statistics per run
  int              stat_legal;
  int              stat_refused;
  int              stat_reads;
  int              stat_writes;
  int              stat_write_beats;
  int              stat_completions;
  int              stat_early;
  int              stat_ahead;
  int              stat_events;
  int              stat_spurious;
  int              stat_missing;
  int              stat_rule_checks;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("  error at cycle %0d: %s", cycle, what);
    end
  endtask

  // Configuration

  function automatic lmc_cfg_t make_cfg(int layers, bit half, bit merged, int rl, int wl,
                                        int gap_rw, int gap_wr, bit select);
    lmc_cfg_t value = '0;
    value.boot.layers_log2 = (layers == 2) ? 2'd1 : (layers == 4) ? 2'd2 : 2'd3;
    value.boot.merged      = merged;
    value.timing_sel       = select;
    value.timing[select].half_rate = half;
    value.timing[select].rl        = 6'(rl);
    value.timing[select].wl        = 6'(wl);
    value.timing[select].gap_rw    = 4'(gap_rw);
    value.timing[select].gap_wr    = 4'(gap_wr);
    // Give the idle set different values to catch a wrong set select
    value.timing[!select].half_rate = !half;
    value.timing[!select].rl        = 6'(rl + 3);
    value.timing[!select].wl        = 6'(wl + 5);
    value.timing[!select].gap_rw    = 4'(gap_rw ^ 4'h5);
    value.timing[!select].gap_wr    = 4'(gap_wr ^ 4'ha);
    return value;
  endfunction

  function automatic string describe();
    return $sformatf("%0d layers, %s rate, %s, RL %0d, WL %0d, gaps %0d/%0d", model.layers,
                     (model.beats == 4) ? "full" : "half",
                     model.merged ? "merged" : "independent", model.rl, model.wl, model.gap_rw,
                     model.gap_wr);
  endfunction

  task automatic clear_scoreboard();
    planned_cmd = '0;
    wline_due   = 0;
    rtag_due    = 0;
    expected_write.delete();
    drive_read.delete();
    expected_done.delete();
    expected_events.delete();
    reads_in_flight.delete();
    slot_used.delete();
    cfg_change                = 0;
    spurious_before_next_read = 0;
    storm_cycles              = 0;
    missing_next_read_beat    = -1;
    forced_index              = -1;
    forced_dir                = -1;
  endtask

  task automatic clear_stats();
    stat_legal       = 0;
    stat_refused     = 0;
    stat_reads       = 0;
    stat_writes      = 0;
    stat_write_beats = 0;
    stat_completions = 0;
    stat_early       = 0;
    stat_ahead       = 0;
    stat_events      = 0;
    stat_spurious    = 0;
    stat_missing     = 0;
    stat_rule_checks = 0;
  endtask

  // Reset the engine and start a run with a fresh model
  task automatic start_run(int layers, bit half, bit merged, int rl, int wl, int gap_rw,
                           int gap_wr, bit select);
    @(posedge clk);
    #1;
    rst_n         = 1'b0;
    regs_init_start = 1'b0;
    sched_all_cmd = '0;
    queue_slot_wline      = '0;
    queue_slot_rtag_valid = 1'b0;
    phy_slot_rd_beat      = '0;
    cfg = make_cfg(layers, half, merged, rl, wl, gap_rw, gap_wr, select);
    repeat (3) @(posedge clk);
    clear_scoreboard();
    clear_stats();
    cycle            = 0;
    init_start_cycle = pick(4);
    model.configure(layers, half, merged, rl, wl, gap_rw, gap_wr, init_start_cycle + 1);
    rule_settle = 0;
  endtask

  // Booking a command

  task automatic book_write(slots_t slot);
    lmc_wr_line_t line;
    line.valid = 1'b1;
    for (int word = 0; word < 8; word++) begin
      line.data[64*word+:64] = next_random();
    end
    line.word_mask = chance(30) ? 8'(next_random()) : 8'h00;
    line.poison    = chance(poison_percent) ? 8'(1 << pick(8)) : 8'h00;
    wline_due  = 1;
    wline_next = line;
    for (int beat = 0; beat < 4; beat++) begin
      expected_beat_t expected;
      int             beat_cycle;
      int             lane;
      expected.valid = 1;
      expected.mask  = line.word_mask[2*beat+:2];
      expected.data  = line.data[128*beat+:128];
      for (int half = 0; half < 2; half++) begin
        logic [7:0] check;
        check = reference_check(line.data[64*(2*beat+half)+:64]);
        if (line.poison[2*beat+half]) check ^= 8'h03;
        expected.check[8*half+:8] = check;
      end
      beat_cycle = model.cycle_of(slot[beat]);
      lane       = int'(slot[beat] % model.beats);
      checks++;
      if (expected_write.exists(4 * beat_cycle + lane)) begin
        fail($sformatf("model booked write slot %0d twice", slot[beat]));
      end
      expected_write[4 * beat_cycle + lane] = expected;
    end
    stat_writes++;
  endtask

  task automatic book_read(slots_t slot, lmc_dram_addr_t addr);
    lmc_ret_tag_t   tag;
    expected_cpl_t  done;
    lmc_err_event_t event_value;
    logic [7:0]     poison_words;
    logic [7:0]     ue_words;
    logic [7:0]     missing_words;
    int             done_cycle;
    int             drop_beat;

    tag.kind   = lmc_ret_kind_e'(pick(4));
    tag.index  = 6'(next_random());
    rtag_due   = 1;
    rtag_next  = tag;
    done.tag   = tag;
    done.issue = cycle;
    done.data_known    = '1;
    done.corrected     = '0;
    done.uncorrectable = '0;
    done.phy_error     = 0;
    poison_words       = '0;
    ue_words           = '0;
    missing_words      = '0;

    drop_beat = -1;
    if (missing_next_read_beat >= 0) begin
      drop_beat              = missing_next_read_beat;
      missing_next_read_beat = -1;
    end else if (chance(missing_percent)) begin
      drop_beat = pick(4);
    end

    // Build each beat as the stack returns it
    for (int beat = 0; beat < 4; beat++) begin
      lmc_beat_t value;
      int        pins;
      int        lane;
      value.valid = 1'b1;
      value.mask  = '0;
      for (int half = 0; half < 2; half++) begin
        int          word;
        logic [63:0] data;
        logic [71:0] codeword;
        logic [7:0]  syndrome;
        word = 2 * beat + half;
        data = next_random();
        done.data[64*word+:64] = data;
        codeword = {reference_check(data), data};
        if (chance(poison_percent)) begin
          codeword[71:64] ^= 8'h03;
        end else if (chance(double_percent)) begin
          int first  = pick(72);
          int second = (first + 1 + pick(71)) % 72;
          codeword ^= (72'd1 << first) | (72'd1 << second);
        end else if (chance(corrected_percent)) begin
          codeword ^= 72'd1 << pick(72);
        end
        syndrome = codeword[71:64] ^ reference_check(codeword[63:0]);
        if (syndrome != 0) begin
          bit single = $onehot(syndrome);
          for (int position = 0; position < 64; position++) begin
            if (syndrome == reference_columns[position]) single = 1;
          end
          if (single) begin
            done.corrected[word] = 1'b1;
          end else begin
            done.uncorrectable[word] = 1'b1;
            done.data_known[word]    = 1'b0;
            if (syndrome == 8'h03) poison_words[word] = 1'b1;
            else ue_words[word] = 1'b1;
          end
        end
        value.data[64*half+:64] = codeword[63:0];
        value.check[8*half+:8]  = codeword[71:64];
      end
      if (beat == drop_beat) begin
        value.valid = 1'b0;
        done.phy_error = 1;
        for (int half = 0; half < 2; half++) begin
          done.corrected[2*beat+half]     = 1'b0;
          done.uncorrectable[2*beat+half] = 1'b1;
          done.data_known[2*beat+half]    = 1'b0;
          poison_words[2*beat+half]       = 1'b0;
          ue_words[2*beat+half]           = 1'b0;
        end
        missing_words[2*beat+:2] = 2'b11;
        stat_missing++;
      end
      pins = model.cycle_of(slot[beat]);
      lane = int'(slot[beat] % model.beats);
      drive_read[4 * pins + lane] = value;
    end

    // Place a valid with no owner in the slot before the burst
    if (spurious_before_next_read) begin
      longint early = slot[0] - (model.merged ? 1 : model.layers);
      if (early >= model.slot_of(cycle + 1, 0) && model.dir_of(early) != DIR_READ) begin
        lmc_beat_t value = '0;
        int        pins = model.cycle_of(early);
        value.valid = 1'b1;
        value.data  = {2{next_random()}};
        drive_read[4 * pins + int'(early % model.beats)] = value;
        expect_spurious(early, pins + 1);
        spurious_before_next_read = 0;
      end
    end

    done_cycle = model.cycle_of(slot[3]) + 1;
    checks++;
    if (expected_done.exists(done_cycle)) begin
      fail("model expects two completions in one cycle");
    end
    done.poisoned = poison_words;
    done.addr     = addr;
    expected_done[done_cycle] = done;
    reads_in_flight.push_back('{issue: cycle, done: done_cycle});

    // Predict the one error event of this access
    event_value = '0;
    event_value.addr = addr;
    if (missing_words != 0) begin
      event_value.valid = 1'b1;
      event_value.kind  = LMC_ERR_PHY;
      event_value.words = missing_words;
    end else if (tag.kind != LMC_RET_SCRUB) begin
      if (ue_words != 0) begin
        event_value.valid = 1'b1;
        event_value.kind  = LMC_ERR_UE;
        event_value.words = ue_words;
      end else if (tag.kind == LMC_RET_HOST && poison_words != 0) begin
        event_value.valid = 1'b1;
        event_value.kind  = LMC_ERR_POISON;
        event_value.words = poison_words;
      end else if (done.corrected != 0) begin
        event_value.valid = 1'b1;
        event_value.kind  = LMC_ERR_CE;
        event_value.words = done.corrected;
      end
    end
    if (event_value.valid) begin
      expected_events.push_back('{event_value: event_value, deadline: done_cycle + EVENT_DEADLINE});
    end
    stat_reads++;
  endtask

  task automatic expect_spurious(longint slot, int capture);
    lmc_err_event_t event_value = '0;
    event_value.valid      = 1'b1;
    event_value.kind       = LMC_ERR_PHY;
    event_value.addr.layer = 3'(model.owner(slot));
    expected_events.push_back('{event_value: event_value, deadline: capture + EVENT_DEADLINE});
    stat_spurious++;
  endtask

  // One clock cycle

  // Drive a valid in a lane whose slot no read expects
  task automatic inject_spurious(int lane);
    longint slot = model.slot_of(cycle, lane);
    if (phy_slot_rd_beat[lane].valid) return;
    if (lane < model.beats && model.dir_of(slot) == DIR_READ) return;
    phy_slot_rd_beat[lane].valid = 1'b1;
    phy_slot_rd_beat[lane].data  = {2{next_random()}};
    phy_slot_rd_beat[lane].check = 16'(next_random());
    // Lanes 2 and 3 are ignored at half rate
    if (lane < model.beats) begin
      expect_spurious(slot, cycle + 1);
    end
  endtask

  task automatic drive_inputs();
    if (cfg_change) begin
      cfg        = cfg_next;
      cfg_change = 0;
    end
    sched_all_cmd   = planned_cmd;
    planned_cmd     = '0;
    regs_init_start = (cycle == init_start_cycle);

    queue_slot_wline = '0;
    if (wline_due) begin
      queue_slot_wline = wline_next;
      wline_due        = 0;
    end
    queue_slot_rtag_valid = 1'b0;
    queue_slot_rtag       = '0;
    if (rtag_due) begin
      queue_slot_rtag_valid = 1'b1;
      queue_slot_rtag       = rtag_next;
      rtag_due              = 0;
    end

    // Return read beats and, now and then, a valid in an idle slot
    phy_slot_rd_beat = '0;
    for (int lane = 0; lane < 4; lane++) begin
      if (drive_read.exists(4 * cycle + lane)) begin
        phy_slot_rd_beat[lane] = drive_read[4 * cycle + lane];
        drive_read.delete(4 * cycle + lane);
      end
    end
    if (cycle > model.origin && (storm_cycles > 0 || (traffic_on && chance(spurious_percent)))) begin
      int lanes = (storm_cycles > 0) ? 4 : 1 + pick(2);
      int first = pick(4);
      for (int count = 0; count < lanes; count++) begin
        inject_spurious((first + count) % 4);
      end
      if (storm_cycles > 0) storm_cycles--;
    end

    // Move some open rows
    for (int count = 0; count < 4; count++) begin
      bank_all_open_row[pick(LMC_BANKS_MAX)] = 16'(next_random());
    end
  endtask

  // Compare one completed line with the model
  task automatic check_line(input lmc_rd_cpl_t cpl, input expected_cpl_t expected, input string what);
    checks++;
    if (cpl.tag !== expected.tag) begin
      fail($sformatf("%s completion tag %h, expected %h", what, cpl.tag, expected.tag));
    end
    checks++;
    if (cpl.corrected !== expected.corrected
        || cpl.uncorrectable !== expected.uncorrectable
        || cpl.poisoned !== expected.poisoned
        || cpl.phy_error !== expected.phy_error) begin
      fail($sformatf("%s read %0d flags corrected %b/%b uncorrectable %b/%b phy %b/%b", what,
                     expected.issue, cpl.corrected, expected.corrected,
                     cpl.uncorrectable, expected.uncorrectable, cpl.phy_error, expected.phy_error));
    end
    for (int word = 0; word < 8; word++) begin
      checks++;
      if (expected.data_known[word] && cpl.data[64*word+:64] !== expected.data[64*word+:64]) begin
        fail($sformatf("%s read %0d word %0d data differs", what, expected.issue, word));
      end
    end
  endtask

  task automatic check_outputs();
    // Frame marker
    checks++;
    if (slot_phy_frame_start !== (cycle >= model.origin && model.frame_start(cycle))) begin
      fail($sformatf("frame start %b in frame cycle %0d", slot_phy_frame_start,
                     cycle - model.origin));
    end

    // Write beats in their lanes and cycle
    for (int lane = 0; lane < 4; lane++) begin
      expected_beat_t expected = '{default: '0};
      if (expected_write.exists(4 * cycle + lane)) expected = expected_write[4 * cycle + lane];
      checks++;
      if (slot_phy_wr_beat[lane].valid !== expected.valid) begin
        fail($sformatf("write lane %0d valid %b, model %b", lane, slot_phy_wr_beat[lane].valid,
                       expected.valid));
      end else if (expected.valid) begin
        stat_write_beats++;
        checks++;
        if (slot_phy_wr_beat[lane].data !== expected.data
            || slot_phy_wr_beat[lane].check !== expected.check
            || slot_phy_wr_beat[lane].mask !== expected.mask) begin
          fail($sformatf("write lane %0d beat differs (check %h/%h mask %b/%b)", lane,
                         slot_phy_wr_beat[lane].check, expected.check,
                         slot_phy_wr_beat[lane].mask, expected.mask));
        end
        slot_used[4 * cycle + lane] = 1;
      end
    end
    for (int lane = 0; lane < 4; lane++) expected_write.delete(4 * cycle + lane);

    // Read completions, early at the last beat and on the completion bus a cycle later
    checks++;
    if (expected_done.exists(cycle + 1)) begin
      if (!slot_host_early_cpl.valid) begin
        fail($sformatf("read issued in cycle %0d had no early completion", expected_done[cycle + 1].issue));
      end else begin
        stat_early++;
        check_line(slot_host_early_cpl, expected_done[cycle + 1], "early");
      end
    end else if (slot_host_early_cpl.valid) begin
      fail("early completion with no read due");
    end

    // Tag of the next cycle's early completion
    checks++;
    if (expected_done.exists(cycle + 2)) begin
      if (!slot_host_early_next_valid) begin
        fail($sformatf("read issued in cycle %0d was not named a cycle ahead", expected_done[cycle + 2].issue));
      end else if (slot_host_early_next_tag !== expected_done[cycle + 2].tag) begin
        fail($sformatf("tag named ahead %h, expected %h", slot_host_early_next_tag, expected_done[cycle + 2].tag));
      end else begin
        stat_ahead++;
      end
    end else if (slot_host_early_next_valid) begin
      fail("tag named ahead with no read due");
    end
    checks++;
    if (expected_done.exists(cycle)) begin
      expected_cpl_t expected = expected_done[cycle];
      if (!slot_all_cpl.valid) begin
        fail($sformatf("read issued in cycle %0d did not complete", expected.issue));
      end else begin
        stat_completions++;
        check_line(slot_all_cpl, expected, "bus");
        checks++;
        if (slot_scrub_addr !== expected.addr) begin
          fail($sformatf("read %0d completed with address %h, expected %h", expected.issue, slot_scrub_addr,
                         expected.addr));
        end
      end
      expected_done.delete(cycle);
    end else if (slot_all_cpl.valid) begin
      fail("completion with no read due");
    end
    while (reads_in_flight.size() > 0 && reads_in_flight[0].done < cycle) begin
      void'(reads_in_flight.pop_front());
    end

    // Error events, matched in any order within a deadline
    if (slot_regs_err.valid) begin
      int found = -1;
      foreach (expected_events[index]) begin
        if (found < 0 && expected_events[index].event_value == slot_regs_err) found = index;
      end
      checks++;
      if (found < 0) begin
        fail($sformatf("unexpected error event kind %0d words %b layer %0d row %h", slot_regs_err.kind,
                       slot_regs_err.words, slot_regs_err.addr.layer, slot_regs_err.addr.row));
      end else begin
        expected_events.delete(found);
        stat_events++;
      end
    end
    foreach (expected_events[index]) begin
      checks++;
      if (expected_events[index].deadline < cycle) begin
        fail($sformatf("error event kind %0d layer %0d never came",
                       expected_events[index].event_value.kind,
                       expected_events[index].event_value.addr.layer));
        expected_events[index].deadline = WATCHDOG_CYCLES;
      end
    end

    // Read beats count towards the slots of their own cycle
    if (cycle >= model.origin) begin
      for (int lane = 0; lane < model.beats; lane++) begin
        if (phy_slot_rd_beat[lane].valid) begin
          slot_used[4 * cycle + lane] = 1;
        end
      end
    end
    if (cycle >= 2 && rule_settle == 0) begin
      int expected_slots [8] = '{default: 0};
      for (int lane = 0; lane < model.beats; lane++) begin
        if (slot_used.exists(4 * (cycle - 2) + lane)) begin
          expected_slots[model.owner(model.slot_of(cycle - 2, lane))]++;
        end
      end
      for (int layer = 0; layer < 8; layer++) begin
        int expected = expected_slots[layer];
        checks++;
        if (int'(slot_regs_data_slots[layer]) != expected) begin
          fail($sformatf("layer %0d data slots %0d, model %0d", layer, slot_regs_data_slots[layer],
                         expected));
        end
      end
      checks++;
      if (int'(slot_regs_total_slots) != ((cycle - 2 >= model.origin) ? model.beats : 0)) begin
        fail($sformatf("total slots %0d in frame cycle %0d", slot_regs_total_slots,
                       cycle - 2 - model.origin));
      end
    end
    for (int lane = 0; lane < 4; lane++) slot_used.delete(4 * (cycle - 2) + lane);
  endtask

  // Readiness seen in the cycle before, which tells whether a command in this cycle's successor is admitted
  logic [LMC_LAYERS_MAX-1:0] rd_ok_prev = '0;
  logic [LMC_LAYERS_MAX-1:0] wr_ok_prev = '0;

  // Compare readiness with the model two cycles ahead, counting commands up to this cycle
  task automatic check_admission();
    int in_flight = 0;
    if (rule_settle > 0) return;
    if (cycle < model.origin) begin
      checks++;
      if (slot_sched_rd_ok != 0 || slot_sched_wr_ok != 0) fail("readiness before the frames run");
      return;
    end
    foreach (reads_in_flight[index]) begin
      if (reads_in_flight[index].issue <= cycle && reads_in_flight[index].done >= cycle + 1) in_flight++;
    end
    for (int direction = 0; direction < 2; direction++) begin
      for (int index = 0; index < 8; index++) begin
        bit write = direction[0];
        bit ok = write ? slot_sched_wr_ok[index] : slot_sched_rd_ok[index];
        bit legal;
        bit rule;
        if (index >= model.indices()) begin
          checks++;
          if (ok) fail($sformatf("%s ok for index %0d outside the stack", write ? "write" : "read", index));
          continue;
        end
        legal = model.legal(cycle + 2, write, index);
        rule  = model.rule(cycle + 2, write, index) && (write || in_flight <= READ_TRACK - 2);
        checks++;
        if (ok && !legal) begin
          fail($sformatf("%s ok for index %0d where the slots are not free or a gap breaks",
                         write ? "write" : "read", index));
        end
        if (legal) begin
          stat_legal++;
          if (!ok) stat_refused++;
        end
        if (check_rule) begin
          stat_rule_checks++;
          checks++;
          if (ok != rule) begin
            fail($sformatf("%s ok %b for index %0d, admission rule says %b", write ? "write" : "read",
                           ok, index, rule));
          end
        end
      end
    end
  endtask

  // Record the command of this cycle and pick the next one
  task automatic book_current();
    lmc_col_cmd_t col = sched_all_cmd.col;

    if (col.valid) begin
      slots_t         slot;
      int             index = model.merged ? int'(col.layer_group) : int'(col.layer);
      lmc_dram_addr_t addr;
      checks++;
      if (!model.place(cycle, col.write, index, slot)) begin
        fail("issued command has no slot");
      end
      if (col.write) begin
        book_write(slot);
      end else begin
        addr.layer      = col.layer;
        addr.bank_group = col.bank[3:2];
        addr.bank       = col.bank[1:0];
        addr.row        = bank_all_open_row[{model.merged ? 3'd0 : col.layer, col.bank}];
        addr.col        = col.col;
        book_read(slot, addr);
      end
      model.book(col.write, index, slot);
      booked_slot  = slot;
      booked_cycle = cycle;
    end
  endtask

  // Plan the next command on the readiness seen in the cycle before, as stage 2 of the scheduler does
  task automatic plan_next();
    int candidates_index [$];
    int candidates_dir [$];

    if (!traffic_on || cycle < model.origin) return;
    if (chance(switch_percent)) prefer_write = !prefer_write;
    if (!chance(issue_percent)) return;

    // Note the first cycle a forced command could legally issue
    if (forced_dir >= 0 && forced_legal < 0 && model.legal(cycle + 1, forced_dir[0], forced_index)) begin
      forced_legal = cycle;
    end

    // Candidates the engine allows and that do not meet this cycle's command
    for (int direction = 0; direction < 2; direction++) begin
      for (int index = 0; index < model.indices(); index++) begin
        bit write = direction[0];
        bit ok = write ? wr_ok_prev[index] : rd_ok_prev[index];
        if (forced_dir >= 0 && (forced_dir != direction || forced_index != index)) continue;
        if (ok && model.legal(cycle + 1, write, index)) begin
          candidates_index.push_back(index);
          candidates_dir.push_back(direction);
        end
      end
    end
    if (candidates_index.size() > 0) begin
      int choice = -1;
      int preferred [$];
      foreach (candidates_dir[position]) begin
        if (candidates_dir[position] == int'(prefer_write)) preferred.push_back(position);
      end
      // Hold the other direction back most of the time, as a scheduler in
      // read or write mode does, so that the bus turns around
      if (forced_dir >= 0) choice = 0;
      else if (preferred.size() > 0) choice = preferred[pick(preferred.size())];
      else if (chance(10)) choice = pick(candidates_index.size());
      if (choice >= 0) begin
        lmc_col_cmd_t next = '0;
        next.valid    = 1'b1;
        next.write    = candidates_dir[choice][0];
        next.auto_pre = chance(20);
        next.bank     = 4'(next_random());
        next.col      = 6'(next_random());
        if (model.merged) begin
          next.layer_group = (model.layers == 8) ? candidates_index[choice][0] : 1'b0;
          if (model.layers == 8) next.col[0] = next.layer_group;
        end else begin
          next.layer = 3'(candidates_index[choice]);
        end
        planned_cmd.col       = next;
        planned_cmd.col_src   = next.write ? LMC_SRC_WRITE : LMC_SRC_READ;
        planned_cmd.col_entry = 6'(next_random());
        if (forced_dir >= 0) begin
          forced_dir   = -1;
          forced_index = -1;
        end
      end
    end
  endtask

  // Cycles the test sequence has asked for and that have not run yet
  int cycles_pending = 0;

  // Run every requested cycle in this one process. Verilator expands a task
  // with timing controls at each call site, so the per-cycle work is kept out
  // of the tasks that the test sequence calls.
  initial begin
    forever begin
      wait (cycles_pending > 0);
      @(posedge clk);
      #1;
      rst_n = 1'b1;
      drive_inputs();
      @(negedge clk);
      check_outputs();
      book_current();
      check_admission();
      plan_next();
      rd_ok_prev = slot_sched_rd_ok;
      wr_ok_prev = slot_sched_wr_ok;
      if (rule_settle > 0) rule_settle--;
      cycle++;
      total_cycles++;
      if (total_cycles > WATCHDOG_CYCLES) begin
        $display("TEST FAILED: watchdog expired");
        $fatal(1, "watchdog");
      end
      cycles_pending--;
    end
  end

  // Hand cycles to the cycle process and wait until the last one is checked
  task automatic run_cycles(int count);
    cycles_pending = count;
    wait (cycles_pending <= 0);
  endtask

  // Stop issuing and let every burst and event finish
  task automatic drain();
    traffic_on = 0;
    run_cycles(model.rl + model.wl + 40 + EVENT_DEADLINE);
    checks++;
    if (expected_done.size() != 0 || expected_events.size() != 0 || expected_write.size() != 0) begin
      fail($sformatf("%0d completions, %0d events and %0d write cycles left after draining",
                     expected_done.size(), expected_events.size(), expected_write.size()));
    end
  endtask

  task automatic report_run(string name);
    $display("[tb_slot_engine] %s: %s", name, describe());
    $display("    %0d reads, %0d writes, %0d write beats, %0d completions (%0d early, %0d named ahead), %0d events",
             stat_reads, stat_writes, stat_write_beats, stat_completions, stat_early, stat_ahead,
             stat_events);
    $display("    %0d spurious and %0d missing beats injected, %0d rule checks", stat_spurious,
             stat_missing, stat_rule_checks);
    if (stat_legal > 0) begin
      $display("    refused %0d of %0d legal slots (%0.1f%%)", stat_refused, stat_legal,
               100.0 * real'(stat_refused) / real'(stat_legal));
    end
  endtask

  function automatic void default_knobs();
    issue_percent     = 90;
    switch_percent    = 6;
    corrected_percent = 4;
    double_percent    = 2;
    poison_percent    = 1;
    missing_percent   = 1;
    spurious_percent  = 1;
    traffic_on        = 1;
    prefer_write      = 0;
    check_rule        = 1;
  endfunction

  // Tests

  task automatic random_run(int layers, bit half, bit merged, int rl, int wl, int gap_rw, int gap_wr,
                            int cycles);
    default_knobs();
    start_run(layers, half, merged, rl, wl, gap_rw, gap_wr, pick(2) == 1);
    run_cycles(cycles);
    drain();
    report_run("random");
  endtask

  // Issue one forced command as soon as the engine and the model allow it
  task automatic issue_forced(bit write, int index, int limit, output int issued);
    traffic_on    = 1;
    issue_percent = 100;
    forced_dir    = int'(write);
    forced_index  = index;
    forced_legal  = -1;
    issued        = -1;
    for (int step = 0; step < limit && forced_dir >= 0; step++) begin
      run_cycles(1);
    end
    traffic_on = 0;
    if (forced_dir < 0) begin
      run_cycles(1);
      issued = booked_cycle;
    end
    forced_dir   = -1;
    forced_index = -1;
  endtask

  // Turnaround after a burst in the last slot of a turn
  //
  // Readiness is compared with the admission rule in every cycle, so the
  // second command is admitted in exactly the cycle the rule allows.
  task automatic turnaround_run(int layers, bit half, bit merged, bit write_first);
    int     first_issue;
    int     second_issue;
    slots_t first_slot;
    int     last_index;
    default_knobs();
    traffic_on = 0;
    start_run(layers, half, merged, half ? 14 : 12, half ? 7 : 6, 2, 2, half);
    last_index = merged ? ((layers == 8) ? 1 : 0) : layers - 1;
    run_cycles(4 + pick(8));

    issue_forced(write_first, last_index, 64, first_issue);
    first_slot = booked_slot;
    checks++;
    if (first_issue < 0 || model.owner(first_slot[3]) != layers - 1) begin
      fail("first burst did not end in the last slot of a turn");
    end
    issue_forced(!write_first, 0, 200, second_issue);
    checks++;
    if (second_issue < 0) begin
      fail($sformatf("%s after %s in the last slot was never admitted",
                     write_first ? "read" : "write", write_first ? "write" : "read"));
    end else begin
      // A read after a write lands after it, where the rule is exact
      checks++;
      if (write_first && second_issue != forced_legal + 1) begin
        fail($sformatf("read admitted in cycle %0d, first legal issue cycle %0d", second_issue,
                       forced_legal + 1));
      end
      $display("[tb_slot_engine] turnaround %s to %s: %s, issued %0d cycles apart (%0d after the first legal cycle), %0d slots between bursts",
               write_first ? "write" : "read", write_first ? "read" : "write", describe(),
               second_issue - first_issue, second_issue - forced_legal - 1,
               booked_slot[0] - first_slot[3]);
    end
    drain();
  endtask

  // Read bursts after a valid with no owner in the slot before a burst
  task automatic spurious_run(int layers, bit half, bit merged);
    default_knobs();
    corrected_percent = 0;
    double_percent    = 0;
    poison_percent    = 0;
    missing_percent   = 0;
    spurious_percent  = 0;
    start_run(layers, half, merged, half ? 14 : 12, half ? 7 : 6, 2, 2, half);
    prefer_write = 0;
    switch_percent = 0;
    run_cycles(50);
    for (int repeat_count = 0; repeat_count < 20; repeat_count++) begin
      spurious_before_next_read = 1;
      run_cycles(30);
    end
    drain();

    // Fill the event queue with two cycles of valids on every lane
    storm_cycles = 2;
    run_cycles(2);
    drain();
    report_run("spurious beat before a burst");
    checks++;
    if (stat_spurious < 10) fail($sformatf("only %0d spurious beats placed", stat_spurious));
  endtask

  // One missing beat per burst, on chosen bursts only
  task automatic missing_run(int layers, bit half, bit merged);
    default_knobs();
    corrected_percent = 0;
    double_percent    = 0;
    poison_percent    = 0;
    missing_percent   = 0;
    spurious_percent  = 0;
    start_run(layers, half, merged, half ? 14 : 12, half ? 7 : 6, 2, 2, half);
    switch_percent = 0;
    run_cycles(50);
    for (int beat = 0; beat < 4; beat++) begin
      missing_next_read_beat = beat;
      run_cycles(40);
    end
    drain();
    report_run("missing beat");
    checks++;
    if (stat_missing != 4) fail($sformatf("%0d missing beats placed, 4 wanted", stat_missing));
  endtask

  // Switch timing sets between bursts and check the frame restarts
  task automatic switch_run();
    default_knobs();
    start_run(8, 0, 0, 12, 6, 2, 2, 0);
    run_cycles(2000);
    drain();
    report_run("before switch");

    // The new set shows in the next cycle, which starts a frame
    cfg_next   = make_cfg(8, 1, 0, 14, 7, 3, 1, 1);
    cfg_change = 1;
    @(posedge clk);
    #1;
    drive_inputs();
    clear_stats();
    model.configure(8, 1, 0, 14, 7, 3, 1, cycle);
    rule_settle = 3;
    @(negedge clk);
    check_outputs();
    cycle++;
    total_cycles++;
    run_cycles(3);
    traffic_on = 1;
    run_cycles(3000);
    drain();
    report_run("after switch to the half-rate set");
  endtask

  // Reset in the middle of traffic, then an access right after reset
  task automatic reset_run();
    default_knobs();
    start_run(4, 0, 0, 12, 6, 2, 2, 0);
    run_cycles(500);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    #1;
    checks++;
    if (slot_sched_rd_ok != 0 || slot_sched_wr_ok != 0 || slot_all_cpl.valid || slot_regs_err.valid) begin
      fail("outputs active during reset");
    end
    for (int lane = 0; lane < 4; lane++) begin
      checks++;
      if (slot_phy_wr_beat[lane].valid) fail("write lane valid during reset");
    end
    repeat (2) @(posedge clk);
    clear_scoreboard();
    clear_stats();
    cycle            = 0;
    init_start_cycle = 0;
    model.configure(4, 0, 0, 12, 6, 2, 2, 1);
    default_knobs();
    run_cycles(3000);
    drain();
    report_run("after reset under traffic");
  endtask

  initial begin
    total_cycles = 0;
    errors       = 0;
    checks       = 0;
    cfg          = '0;
    regs_init_start       = 1'b0;
    sched_all_cmd         = '0;
    bank_all_open_row     = '0;
    queue_slot_wline      = '0;
    queue_slot_rtag_valid = 1'b0;
    queue_slot_rtag       = '0;
    phy_slot_rd_beat      = '0;
    build_reference();

    $display("[tb_slot_engine] random traffic, every organization and rate");
    for (int layers_log2 = 1; layers_log2 <= 3; layers_log2++) begin
      automatic int layers = 1 << layers_log2;
      random_run(layers, 0, 0, 12, 6, 2, 2, 12000);
      random_run(layers, 1, 0, 14, 7, 2, 2, 12000);
      random_run(layers, 0, 1, 12, 6, 2, 2, 12000);
      random_run(layers, 1, 1, 14, 7, 2, 2, 12000);
    end

    $display("[tb_slot_engine] random latencies and gaps");
    for (int run = 0; run < 12; run++) begin
      automatic int layers = 2 << pick(3);
      automatic int wl     = 4 + pick(20);
      automatic int rl     = 2 + pick(26);
      random_run(layers, pick(2) == 1, pick(2) == 1, rl, wl, pick(16), pick(16), 6000);
    end

    $display("[tb_slot_engine] longest latencies");
    random_run(8, 1, 0, 63, 63, 15, 15, 6000);
    random_run(4, 0, 1, 63, 40, 3, 1, 6000);

    // At RL 2 a merged burst is named ahead in the cycle its tag arrives from the queue
    $display("[tb_slot_engine] shortest read latency");
    random_run(4, 0, 1, 2, 4, 2, 2, 6000);
    random_run(8, 0, 1, 2, 4, 2, 2, 6000);
    random_run(4, 0, 0, 2, 4, 2, 2, 6000);

    $display("[tb_slot_engine] write-to-read and read-to-write turnaround at the last slot");
    for (int layers_log2 = 1; layers_log2 <= 3; layers_log2++) begin
      automatic int layers = 1 << layers_log2;
      for (int half = 0; half < 2; half++) begin
        for (int merged = 0; merged < 2; merged++) begin
          turnaround_run(layers, half[0], merged[0], 1);
          turnaround_run(layers, half[0], merged[0], 0);
        end
      end
    end

    $display("[tb_slot_engine] spurious valid before a burst");
    spurious_run(4, 0, 0);
    spurious_run(8, 1, 0);
    spurious_run(2, 0, 1);

    $display("[tb_slot_engine] missing beat");
    missing_run(4, 0, 0);
    missing_run(8, 0, 0);
    missing_run(2, 1, 1);

    $display("[tb_slot_engine] timing-set switch");
    switch_run();

    $display("[tb_slot_engine] reset under traffic");
    reset_run();

    $display("[tb_slot_engine] long run past every counter wrap");
    random_run(8, 0, 0, 12, 6, 2, 2, 150000);

    $display("[tb_slot_engine] %0d cycles, %0d errors", total_cycles, errors);
    $display("[tb_slot_engine] %0d checks performed", checks);
    if (errors != 0) begin
      $display("TEST FAILED: %0d mismatches", errors);
      $fatal(1, "mismatches");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
