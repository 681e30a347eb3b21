// Command queue unit testbench

module tb_cmd_queue;

  import lmc_pkg::*;
  import tb_cmd_queue_pkg::*;

  parameter int unsigned RD_ENTRIES = LMC_RD_ENTRIES;
  parameter int unsigned WR_ENTRIES = LMC_WR_ENTRIES;
  parameter int unsigned SEED = 1;
  parameter int unsigned RANDOM_CYCLES = 30000;

  localparam int unsigned WATCHDOG = 4000;
  localparam int unsigned HOST_TAGS = LMC_HOST_READS;
  localparam int unsigned COPY_TAGS = LMC_COPY_SLOTS;
  localparam int unsigned FILL_LINES = 4;

  // Scheduler classes of a pick
  typedef enum int {
    PICK_READ,
    PICK_WRITE,
    PICK_FILL
  } pick_kind_e;

  typedef struct {
    bit             valid;
    pick_kind_e     kind;
    int             entry;
    lmc_dram_addr_t addr;
  } pick_record_t;

  typedef struct {
    longint      due;
    lmc_rd_cpl_t cpl;
  } completion_t;

  typedef struct {
    bit                   valid;
    lmc_dram_addr_t       addr;
    logic [LMC_WORDS-1:0] bad;
  } fill_record_t;

  // DUT signals
  logic                                               clk;
  logic                                               rst_n;
  lmc_cfg_t                                           cfg;
  lmc_req_t                                           map_queue_req;
  logic                                               map_queue_valid;
  logic                                               queue_map_rd_ready;
  logic                                               queue_map_wr_ready;
  logic           [              6:0]                 queue_sched_rd_count;
  logic           [    $clog2(RD_ENTRIES)-1:0]        queue_sched_rd_free;
  logic           [   WR_ENTRIES-1:0]                 sched_queue_wr_closed;
  logic                                               queue_host_wr_ack;
  lmc_rd_fwd_t                                        queue_all_fwd;
  logic                                               host_queue_fwd_ready;
  lmc_sched_ent_t [   RD_ENTRIES-1:0]                 queue_sched_rd_ent;
  lmc_sched_ent_t [   WR_ENTRIES-1:0]                 queue_sched_wr_ent;
  logic           [   RD_ENTRIES-1:0][RD_ENTRIES-1:0] queue_sched_rd_older;
  logic           [   WR_ENTRIES-1:0][WR_ENTRIES-1:0] queue_sched_wr_older;
  logic           [   RD_ENTRIES-1:0][RD_ENTRIES-1:0] queue_sched_rd_same;
  logic           [   WR_ENTRIES-1:0][WR_ENTRIES-1:0] queue_sched_wr_same;
  logic           [   RD_ENTRIES-1:0][WR_ENTRIES-1:0] queue_sched_rw_same;
  logic           [              6:0]                 queue_sched_wr_count;
  lmc_pick_t                                          sched_queue_pick;
  lmc_cmd_issue_t                                     sched_all_cmd;
  logic           [LMC_BANKS_MAX-1:0]                 bank_all_open;
  logic           [LMC_BANKS_MAX-1:0][ LMC_ROW_W-1:0] bank_all_open_row;
  lmc_wr_line_t                                       queue_slot_wline;
  logic                                               queue_slot_rtag_valid;
  lmc_ret_tag_t                                       queue_slot_rtag;
  lmc_rd_cpl_t                                        slot_all_cpl;
  logic                                               queue_seq_empty;
  lmc_err_event_t                                     queue_regs_err;
  logic           [              6:0]                 queue_regs_rd_count;
  logic           [              6:0]                 queue_regs_wr_count;

  lmc_cmd_queue #(
      .RD_ENTRIES(RD_ENTRIES),
      .WR_ENTRIES(WR_ENTRIES)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (cfg),
      .map_queue_req        (map_queue_req),
      .map_queue_valid      (map_queue_valid),
      .queue_map_rd_ready   (queue_map_rd_ready),
      .queue_map_wr_ready   (queue_map_wr_ready),
      .queue_host_wr_ack    (queue_host_wr_ack),
      .queue_all_fwd        (queue_all_fwd),
      .host_queue_fwd_ready (host_queue_fwd_ready),
      .queue_sched_rd_ent   (queue_sched_rd_ent),
      .queue_sched_wr_ent   (queue_sched_wr_ent),
      .queue_sched_rd_older (queue_sched_rd_older),
      .queue_sched_wr_older (queue_sched_wr_older),
      .queue_sched_rd_same  (queue_sched_rd_same),
      .queue_sched_wr_same  (queue_sched_wr_same),
      .queue_sched_rw_same  (queue_sched_rw_same),
      .queue_sched_rd_count (queue_sched_rd_count),
      .queue_sched_wr_count (queue_sched_wr_count),
      .queue_sched_rd_free  (queue_sched_rd_free),
      .sched_queue_wr_closed(sched_queue_wr_closed),
      .sched_queue_pick     (sched_queue_pick),
      .sched_all_cmd        (sched_all_cmd),
      .bank_all_open        (bank_all_open),
      .bank_all_open_row    (bank_all_open_row),
      .queue_slot_wline     (queue_slot_wline),
      .queue_slot_rtag_valid(queue_slot_rtag_valid),
      .queue_slot_rtag      (queue_slot_rtag),
      .slot_all_cpl         (slot_all_cpl),
      .queue_seq_empty      (queue_seq_empty),
      .queue_regs_err       (queue_regs_err),
      .queue_regs_rd_count  (queue_regs_rd_count),
      .queue_regs_wr_count  (queue_regs_wr_count)
  );

  // Poison event waiting for its forward
  typedef struct {
    int unsigned          addr;
    logic [LMC_WORDS-1:0] words;
  } poison_event_t;

  // Testbench state
  queue_model                   model;
  longint                       cycle;
  longint                       last_progress;
  lmc_req_t                     pending_requests[            $];
  bit                           request_active;
  lmc_req_t                     request_current;
  bit                           expect_ack;
  pick_record_t                 pick_q;
  pick_record_t                 issue_q;
  completion_t                  completions     [            $];
  fill_record_t                 fills           [   FILL_LINES];
  poison_event_t                poison_events   [            $];
  logic         [LMC_WORDS-1:0] last_wline_mask [int unsigned];
  bit                           bank_open       [LMC_BANKS_MAX];
  logic         [LMC_ROW_W-1:0] bank_row        [LMC_BANKS_MAX];
  bit                           host_tag_busy   [    HOST_TAGS];
  bit                           copy_tag_busy   [    COPY_TAGS];
  bit                           scrub_busy;
  bit                           scrub_wb_owed;
  lmc_rd_fwd_t                  fwd_held;
  bit                           fwd_was_waiting;

  // Age order of read picks, resolved when both reads have issued
  typedef struct {
    int     entry;
    longint sequence_number;
    bit     older;
  } order_note_t;

  order_note_t pick_notes           [RD_ENTRIES][$];
  order_note_t wait_notes           [RD_ENTRIES][$];
  bit             fast_offer;
  bit             pick_fast;
  lmc_dram_addr_t request_fast_addr;
  bit          request_accepted;

  // Scheduler and environment policy
  bit          allow_read;
  bit          allow_write;
  bit          allow_fill;
  bit          prefer_write;
  int unsigned pick_percent;
  int unsigned fwd_ready_percent;
  int unsigned row_cmd_percent;
  int unsigned cpl_delay_min;
  int unsigned cpl_delay_max;
  bit          random_traffic;
  bit          pick_on_unpin;
  int unsigned request_percent;

  // Result counters
  int unsigned count_forward;
  int unsigned count_forward_slverr;
  int unsigned count_scrub_drop;
  int unsigned count_dram_reads;
  int unsigned count_fills;
  int unsigned count_wlines;
  int unsigned count_poison_events;
  int unsigned count_accepted;
  int unsigned count_ready_low;
  int unsigned count_order_checks;
  int unsigned count_fast_picks;
  int unsigned count_age_checks;
  int unsigned count_same_bank_checks;

  // Requests whose age flags are followed in the view
  typedef struct {
    lmc_dram_addr_t addr;
    bit             read;
    longint         past_cap_cycle;
  } age_watch_t;

  bit          age_watch_enable;
  age_watch_t  age_watches[$];

  task automatic fail(string reason);
    $display("[%0d] TEST FAILED: %s", cycle, reason);
    $fatal(1, reason);
  endtask

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Address pool small enough for frequent collisions
  function automatic lmc_dram_addr_t random_addr();
    lmc_dram_addr_t addr;
    addr            = '0;
    addr.layer      = cfg.boot.merged ? 3'd0 : 3'($urandom_range(0, 1));
    addr.bank_group = 2'($urandom_range(0, 1));
    addr.bank       = '0;
    addr.row        = 16'($urandom_range(0, 1));
    addr.col        = 6'($urandom_range(0, 3));
    return addr;
  endfunction

  function automatic lmc_dram_addr_t view_addr(lmc_sched_ent_t view);
    lmc_dram_addr_t addr;
    addr.layer      = view.bank[6:4];
    addr.bank_group = view.bank[3:2];
    addr.bank       = view.bank[1:0];
    addr.row        = view.row;
    addr.col        = view.col;
    return addr;
  endfunction

  function automatic line_data_t random_data();
    line_data_t data;
    for (int word = 0; word < LMC_WORDS; word++) begin
      data[word*LMC_WORD_BITS+:LMC_WORD_BITS] = {$urandom(), $urandom()};
    end
    return data;
  endfunction

  function automatic logic [LMC_AXI_STRB_WIDTH-1:0] random_strb();
    logic        [LMC_AXI_STRB_WIDTH-1:0] strb;
    int unsigned                          choice;
    choice = $urandom_range(0, 99);
    strb   = '0;
    if (choice < 40) begin
      strb = '1;
    end else if (choice < 55) begin
      for (int word = 0; word < LMC_WORDS; word++) begin
        if ($urandom_range(0, 1) == 1) begin
          strb[word*8+:8] = 8'hff;
        end
      end
    end else if (choice < 75) begin
      strb = {$urandom(), $urandom()};
    end else if (choice < 85) begin
      strb[$urandom_range(0, LMC_AXI_STRB_WIDTH-1)] = 1'b1;
    end else if (choice < 95) begin
      strb[$urandom_range(0, LMC_WORDS-1)*8+:8] = 8'($urandom_range(1, 254));
    end
    return strb;
  endfunction

  function automatic lmc_req_t base_request(lmc_req_kind_e kind, lmc_dram_addr_t addr);
    lmc_req_t req;
    req          = '0;
    req.kind     = kind;
    req.block    = LMC_BLOCK_W'(addr);
    req.addr     = addr;
    req.qos_high = ($urandom_range(0, 3) == 0);
    return req;
  endfunction

  function automatic lmc_req_t write_request(lmc_req_kind_e kind, lmc_dram_addr_t addr,
                                             logic [LMC_AXI_STRB_WIDTH-1:0] strb);
    lmc_req_t req;
    req      = base_request(kind, addr);
    req.strb = strb;
    req.data = random_data();
    return req;
  endfunction

  // Reads take a tag only when it is sent
  function automatic lmc_req_t read_request(lmc_req_kind_e kind, lmc_dram_addr_t addr);
    lmc_req_t req;
    req = base_request(kind, addr);
    return req;
  endfunction

  function automatic bit take_tag(ref lmc_req_t req);
    case (req.kind)
      LMC_REQ_HOST_RD: begin
        for (int tag = 0; tag < HOST_TAGS; tag++) begin
          if (!host_tag_busy[tag]) begin
            host_tag_busy[tag] = 1'b1;
            req.tag.kind       = LMC_RET_HOST;
            req.tag.index      = LMC_TAG_IDX_W'(tag);
            return 1'b1;
          end
        end
        return 1'b0;
      end
      LMC_REQ_COPY_RD: begin
        for (int tag = 0; tag < COPY_TAGS; tag++) begin
          if (!copy_tag_busy[tag]) begin
            copy_tag_busy[tag] = 1'b1;
            req.tag.kind       = LMC_RET_COPY;
            req.tag.index      = LMC_TAG_IDX_W'(tag);
            return 1'b1;
          end
        end
        return 1'b0;
      end
      LMC_REQ_SCRUB_RD: begin
        if (scrub_busy) begin
          return 1'b0;
        end
        scrub_busy    = 1'b1;
        req.tag.kind  = LMC_RET_SCRUB;
        req.tag.index = '0;
        return 1'b1;
      end
      default: return 1'b1;
    endcase
  endfunction

  function automatic void release_tag(lmc_ret_tag_t tag);
    case (tag.kind)
      LMC_RET_HOST: host_tag_busy[tag.index] = 1'b0;
      LMC_RET_COPY: copy_tag_busy[tag.index] = 1'b0;
      LMC_RET_SCRUB: scrub_busy = 1'b0;
      default: ;
    endcase
  endfunction

  function automatic lmc_req_t random_request();
    lmc_req_t       req;
    int unsigned    choice;
    lmc_dram_addr_t addr;
    addr   = random_addr();
    choice = $urandom_range(0, 99);
    if (choice < 36) begin
      req = read_request(LMC_REQ_HOST_RD, addr);
    end else if (choice < 41) begin
      req = read_request(LMC_REQ_COPY_RD, addr);
    end else if (choice < 45) begin
      req = read_request(LMC_REQ_SCRUB_RD, addr);
    end else if (choice < 50) begin
      req        = write_request(LMC_REQ_COPY_WR, addr, '1);
      req.poison = ($urandom_range(0, 3) == 0) ? 8'($urandom()) : '0;
    end else begin
      req = write_request(LMC_REQ_HOST_WR, addr, random_strb());
      if ($urandom_range(0, 19) == 0) begin
        req.mirror     = 1'b1;
        req.mirror_row = 16'($urandom_range(2, 3));
      end
    end
    return req;
  endfunction

  // Check the age order recorded at earlier picks against request order
  task automatic resolve_order(int entry, longint sequence_number);
    foreach (wait_notes[entry][index]) begin
      order_note_t note;
      note = wait_notes[entry][index];
      if ((sequence_number < note.sequence_number) != note.older) begin
        fail("read age matrix disagrees with request order");
      end
      count_order_checks++;
    end
    wait_notes[entry].delete();
    foreach (pick_notes[entry][index]) begin
      order_note_t note;
      note                 = pick_notes[entry][index];
      note.sequence_number = sequence_number;
      wait_notes[note.entry].push_back(note);
    end
    pick_notes[entry].delete();
  endtask

  // Sample the registered outputs of this cycle
  task automatic check_outputs();
    line_history history;
    read_record  record;

    // Write line of the command issued last cycle
    if (queue_slot_wline.valid != (issue_q.valid && (issue_q.kind == PICK_WRITE))) begin
      fail("write line valid does not follow write issue");
    end
    if (queue_slot_wline.valid) begin
      history = model.line(issue_q.addr);
      count_wlines++;
      last_wline_mask[int'(issue_q.addr)] = queue_slot_wline.word_mask;
      if (!history.apply_dram(
              queue_slot_wline.word_mask, queue_slot_wline.poison, queue_slot_wline.data
          )) begin
        $display("line %h mask %b poison %b", issue_q.addr, queue_slot_wline.word_mask,
                 queue_slot_wline.poison);
        fail("write line leaves DRAM at a value no write order produces");
      end
      last_progress = cycle;
    end

    // Read tag of the read or fill issued last cycle
    if (queue_slot_rtag_valid != (issue_q.valid && (issue_q.kind != PICK_WRITE))) begin
      fail("read tag valid does not follow read issue");
    end
    if (queue_slot_rtag_valid) begin
      completion_t completion;
      history                      = model.line(issue_q.addr);
      completion.due               = cycle + longint'($urandom_range(cpl_delay_min, cpl_delay_max));
      completion.cpl.valid         = 1'b1;
      completion.cpl.tag           = queue_slot_rtag;
      completion.cpl.data          = history.dram.data;
      completion.cpl.uncorrectable = history.dram.poison;
      completion.cpl.corrected     = 8'($urandom()) & ~history.dram.poison;
      completion.cpl.phy_error     = 1'b0;
      if (issue_q.kind == PICK_FILL) begin
        if (queue_slot_rtag.kind != LMC_RET_FILL || queue_slot_rtag.index >= FILL_LINES) begin
          fail("fill issue without a fill tag");
        end
        if (fills[queue_slot_rtag.index].valid) begin
          fail("fill tag reused while its line is outstanding");
        end
        completion.cpl.uncorrectable = history.dram.poison;
        fills[queue_slot_rtag.index].valid = 1'b1;
        fills[queue_slot_rtag.index].addr = issue_q.addr;
        fills[queue_slot_rtag.index].bad = completion.cpl.uncorrectable;
        count_fills++;
      end else begin
        if (!model.reads.exists(model.tag_key(queue_slot_rtag))) begin
          $display("tag %p issue %p", queue_slot_rtag, issue_q);
          fail("read tag of no outstanding read");
        end
        record = model.reads[model.tag_key(queue_slot_rtag)];
        if (verbose) begin
          $display("[%0d] dram read tag %h addr %h", cycle, queue_slot_rtag, record.addr);
        end
        if (record.addr != issue_q.addr) begin
          fail("read entry issued at another address than its request");
        end
        if (!line_equal(history.dram, record.expected)) begin
          $display("tag %p line %h dram poison %b expected poison %b", queue_slot_rtag,
                   record.addr, history.dram.poison, record.expected.poison);
          fail("read from DRAM returns a value other than the last write before it");
        end
        if (record.tag.kind == LMC_RET_SCRUB && $urandom_range(0, 1) == 1 && random_traffic) begin
          lmc_req_t wb;
          wb      = write_request(LMC_REQ_SCRUB_WB, record.addr, '0);
          wb.data = history.dram.data;
          for (int word = 0; word < LMC_WORDS; word++) begin
            if (!history.dram.poison[word] && $urandom_range(0, 2) == 0) begin
              wb.strb[word*8+:8] = 8'hff;
            end
          end
          // The scrubber keeps its one line until the write-back is sent
          if (wb.strb != '0) begin
            pending_requests.push_front(wb);
            scrub_wb_owed = 1'b1;
          end
        end
        resolve_order(issue_q.entry, record.sequence_number);
        model.reads.delete(model.tag_key(queue_slot_rtag));
        if (!scrub_wb_owed || (queue_slot_rtag.kind != LMC_RET_SCRUB)) begin
          release_tag(queue_slot_rtag);
        end
        count_dram_reads++;
      end
      completions.push_back(completion);
      last_progress = cycle;
    end

    // Write acknowledges one cycle after acceptance
    if (queue_host_wr_ack != expect_ack) begin
      fail("host write acknowledge missing or extra");
    end

    // Poison events wait for the host forward that returned the line
    if (queue_regs_err.valid) begin
      if (queue_regs_err.kind != LMC_ERR_POISON) begin
        fail("queue error event of a kind other than poison");
      end
      if (queue_regs_err.words == '0) begin
        fail("poison event with no word marked");
      end
      poison_events.push_back('{addr: int'(queue_regs_err.addr), words: queue_regs_err.words});
      count_poison_events++;
    end
  endtask

  // Forwarded reads and dropped scrub reads, taken at the end of this cycle
  task automatic take_forward();
    read_record record;
    if (fwd_was_waiting && (queue_all_fwd != fwd_held)) begin
      fail("forward changed while waiting for ready");
    end
    fwd_was_waiting = 1'b0;
    if (queue_all_fwd.valid) begin
      if ((queue_all_fwd.tag.kind == LMC_RET_HOST) && !host_queue_fwd_ready) begin
        fwd_was_waiting = 1'b1;
        fwd_held        = queue_all_fwd;
      end else begin
        if (!model.reads.exists(model.tag_key(queue_all_fwd.tag))) begin
          fail("forward of no outstanding read");
        end
        record = model.reads[model.tag_key(queue_all_fwd.tag)];
        if (verbose) begin
          $display("[%0d] forward tag %h resp %0d", cycle, queue_all_fwd.tag, queue_all_fwd.resp);
        end
        if (queue_all_fwd.tag.kind == LMC_RET_SCRUB) begin
          if (!record.drop_allowed) begin
            fail("scrub read dropped with no write of its line queued");
          end
          count_scrub_drop++;
        end else begin
          line_value_t got;
          got.data   = queue_all_fwd.data;
          got.poison = queue_all_fwd.poison;
          if ((queue_all_fwd.resp == LMC_RESP_SLVERR) != (record.expected.poison != '0)) begin
            fail("forward response does not match the poison of the line");
          end
          if (!line_equal(got, record.expected)) begin
            $display("forward tag %h addr %h poison %b", queue_all_fwd.tag, record.addr,
                     record.expected.poison);
            for (int word = 0; word < LMC_WORDS; word++) begin
              $display("  word %0d got %h expected %h", word, got.data[word*64+:64],
                       record.expected.data[word*64+:64]);
            end
            fail("forward returns a value other than the last write before the read");
          end
          count_forward++;
          if (queue_all_fwd.resp == LMC_RESP_SLVERR) begin
            count_forward_slverr++;
          end
          if ((queue_all_fwd.tag.kind == LMC_RET_HOST) && (record.expected.poison != '0)) begin
            int found;
            found = -1;
            foreach (poison_events[index]) begin
              if ((found < 0) && (poison_events[index].addr == int'(record.addr))
                  && (poison_events[index].words == record.expected.poison)) begin
                found = index;
              end
            end
            if (found < 0) begin
              fail("host forward of a poisoned line logged no matching poison event");
            end else begin
              poison_events.delete(found);
            end
          end
        end
        model.reads.delete(model.tag_key(queue_all_fwd.tag));
        release_tag(queue_all_fwd.tag);
        last_progress = cycle;
      end
    end

  endtask

  // Present requests, commands, completions and the open-row table
  task automatic drive_inputs();
    lmc_cmd_issue_t cmd;

    host_queue_fwd_ready = ($urandom_range(0, 99) < fwd_ready_percent);
    take_forward();

    if (!request_active && random_traffic && (pending_requests.size() == 0) && ($urandom_range(
            0, 99
        ) < request_percent)) begin
      pending_requests.push_back(random_request());
    end
    if (!request_active && (pending_requests.size() != 0)) begin
      lmc_req_t req;
      req = pending_requests[0];
      if (take_tag(req)) begin
        void'(pending_requests.pop_front());
        request_current = req;
        request_active  = 1'b1;
      end
    end
    map_queue_valid = request_active;
    map_queue_req   = request_active ? request_current : '0;

    // Request handshake at the end of this cycle, with the ready of its direction
    expect_ack       = 1'b0;
    request_accepted = request_active && (is_read_kind(request_current.kind) ?
                                          queue_map_rd_ready : queue_map_wr_ready);

    // Offer a read into two empty queues to the pick of this cycle, as the
    // scheduler's idle fast path does
    fast_offer = request_accepted && is_read_kind(request_current.kind) &&
                 (queue_sched_rd_count == '0) && (queue_sched_wr_count == '0);
    request_fast_addr = request_current.addr;
    if (request_accepted) begin
      if (verbose) begin
        $display("[%0d] accept kind %0d addr %h tag %h strb %h", cycle, request_current.kind,
                 request_current.addr, request_current.tag, request_current.strb);
      end
      model.accept(request_current);
      if (age_watch_enable) begin
        age_watches.push_back('{addr: request_current.addr,
                                read: is_read_kind(request_current.kind),
                                past_cap_cycle: cycle + 1 + start_age(request_current.waited)});
      end
      if (request_current.kind == LMC_REQ_SCRUB_WB && scrub_wb_owed) begin
        scrub_wb_owed = 1'b0;
        scrub_busy    = 1'b0;
      end
      expect_ack     = (request_current.kind == LMC_REQ_HOST_WR);
      request_active = 1'b0;
      count_accepted++;
      last_progress = cycle;
    end else if (request_active) begin
      count_ready_low++;
    end

    // Column command picked last cycle, then a random row command
    cmd     = '0;
    issue_q = pick_q;
    if (pick_q.valid) begin
      cmd.col.valid = 1'b1;
      cmd.col.write = (pick_q.kind == PICK_WRITE);
      cmd.col.auto_pre = ($urandom_range(0, 3) == 0);
      cmd.col.layer = pick_q.addr.layer;
      cmd.col.bank = {pick_q.addr.bank_group, pick_q.addr.bank};
      cmd.col.col = pick_q.addr.col;
      cmd.col_src       = (pick_q.kind == PICK_READ) ? LMC_SRC_READ :
                          (pick_q.kind == PICK_WRITE) ? LMC_SRC_WRITE : LMC_SRC_FILL;
      cmd.col_entry = LMC_WR_IDX_W'(pick_q.entry);
    end
    if ($urandom_range(0, 99) < row_cmd_percent) begin
      int unsigned    port;
      int unsigned    choice;
      lmc_dram_addr_t target;
      port   = $urandom_range(0, 1);
      choice = $urandom_range(0, 99);
      target = random_addr();
      cmd.row[port].valid  = 1'b1;
      cmd.row[port].layer  = target.layer;
      cmd.row[port].bank   = {target.bank_group, target.bank};
      cmd.row[port].row    = 16'($urandom_range(0, 3));
      if (choice < 60) begin
        cmd.row[port].op = LMC_ROW_ACT;
        if (cmd.col.valid && cmd.col.auto_pre && (cmd.col.layer == target.layer) &&
            (cmd.col.bank == cmd.row[port].bank)) begin
          cmd.row[port].op = LMC_ROW_PRE;
        end
      end else if (choice < 90) begin
        cmd.row[port].op = LMC_ROW_PRE;
      end else if (choice < 95) begin
        cmd.row[port].op         = LMC_ROW_PREA;
        cmd.row[port].all_layers = 1'b1;
      end else begin
        cmd.row[port].op = LMC_ROW_REFAB;
      end
    end
    sched_all_cmd = cmd;

    // Open-row table counting commands through last cycle
    for (int bank = 0; bank < LMC_BANKS_MAX; bank++) begin
      bank_all_open[bank]     = bank_open[bank];
      bank_all_open_row[bank] = bank_row[bank];
    end

    // At most one completion per cycle
    slot_all_cpl = '0;
    for (int index = 0; index < completions.size(); index++) begin
      if (completions[index].due <= cycle) begin
        slot_all_cpl = completions[index].cpl;
        completions.delete(index);
        break;
      end
    end
    if (slot_all_cpl.valid && (slot_all_cpl.tag.kind == LMC_RET_FILL)) begin
      fills[slot_all_cpl.tag.index].valid = 1'b0;
      last_progress = cycle;
    end

  endtask

  // Age an entry starts with, from the cycles its request waited before enqueue
  function automatic longint start_age(logic [LMC_WAIT_W-1:0] waited);
    longint cap;
    cap = longint'(cfg.sched.age_cap);
    return (longint'(waited) >= cap) ? 0 : cap - longint'(waited);
  endfunction

  // Check the past-cap flag of every followed entry against its expected cycle
  task automatic check_ages();
    foreach (age_watches[index]) begin
      lmc_sched_ent_t view;
      bit             due;
      bit             found;
      bit             read;
      int             entries;
      found   = 1'b0;
      read    = age_watches[index].read;
      entries = read ? RD_ENTRIES : WR_ENTRIES;
      for (int entry = 0; entry < entries; entry++) begin
        lmc_sched_ent_t candidate;
        candidate = read ? queue_sched_rd_ent[entry] : queue_sched_wr_ent[entry];
        if (candidate.valid && (view_addr(candidate) == age_watches[index].addr)) begin
          view  = candidate;
          due   = read ? u_dut.queue_sched_rd_due[entry] : u_dut.queue_sched_wr_due[entry];
          found = 1'b1;
        end
      end
      if (!found) begin
        fail("age entry missing from the view");
      end else begin
        if (view.past_cap != (cycle >= age_watches[index].past_cap_cycle)) begin
          $display("[%0d] entry %h past_cap %0b, expected from cycle %0d", cycle,
                   age_watches[index].addr, view.past_cap, age_watches[index].past_cap_cycle);
          fail("past-cap flag at the wrong cycle");
        end
        if (view.past_cap && !due) begin
          fail("entry past the cap is not due");
        end
        count_age_checks++;
      end
    end
  endtask

  // Expected row state of an entry from the table
  function automatic lmc_row_state_e table_state(lmc_sched_ent_t view);
    if (!bank_open[view.bank]) begin
      return LMC_ROWST_CLOSED;
    end
    return (bank_row[view.bank] == view.row) ? LMC_ROWST_HIT : LMC_ROWST_CONFLICT;
  endfunction

  function automatic bit is_read_kind(lmc_req_kind_e kind);
    return kind inside {LMC_REQ_HOST_RD, LMC_REQ_COPY_RD, LMC_REQ_SCRUB_RD};
  endfunction

  // Check the view, then pick one valid entry as the scheduler would
  task automatic check_view_and_pick();
    int         reads       [$];
    int         writes      [$];
    int         fill_entries[$];
    pick_kind_e kind;
    int         entry;
    bit         take;

    for (int index = 0; index < RD_ENTRIES; index++) begin
      if (queue_sched_rd_ent[index].valid) begin
        if (queue_sched_rd_ent[index].fill) begin
          fail("read entry shows a fill");
        end
        if (queue_sched_rd_ent[index].row_state != table_state(queue_sched_rd_ent[index])) begin
          fail("read entry row state disagrees with the open-row table");
        end
        reads.push_back(index);
      end
    end
    for (int index = 0; index < WR_ENTRIES; index++) begin
      if (queue_sched_wr_ent[index].valid) begin
        if (queue_sched_wr_ent[index].row_state != table_state(queue_sched_wr_ent[index])) begin
          fail("write entry row state disagrees with the open-row table");
        end
        if (queue_sched_wr_ent[index].fill) begin
          fill_entries.push_back(index);
        end else begin
          writes.push_back(index);
        end
      end
    end

    // Older matrix is a strict order over valid entries
    if (cycle % 8 == 0) begin
      foreach (reads[first]) begin
        foreach (reads[second]) begin
          if (first != second &&
              (queue_sched_rd_older[reads[first]][reads[second]] ==
               queue_sched_rd_older[reads[second]][reads[first]])) begin
            fail("read age matrix is not an order");
          end
        end
      end
      foreach (writes[first]) begin
        foreach (writes[second]) begin
          if (first != second &&
              (queue_sched_wr_older[writes[first]][writes[second]] ==
               queue_sched_wr_older[writes[second]][writes[first]])) begin
            fail("write age matrix is not an order");
          end
        end
      end
    end

    // Same-bank matrices agree with the banks of the view, across both queues
    if (cycle % 8 == 4) begin
      for (int first = 0; first < RD_ENTRIES; first++) begin
        if (!queue_sched_rd_ent[first].valid) continue;
        for (int second = 0; second < RD_ENTRIES; second++) begin
          if (queue_sched_rd_ent[second].valid && (queue_sched_rd_same[first][second] !=
                                                   (queue_sched_rd_ent[first].bank ==
                                                    queue_sched_rd_ent[second].bank))) begin
            fail("read same-bank matrix disagrees with the entry banks");
          end
        end
        for (int second = 0; second < WR_ENTRIES; second++) begin
          if (queue_sched_wr_ent[second].valid && (queue_sched_rw_same[first][second] !=
                                                   (queue_sched_rd_ent[first].bank ==
                                                    queue_sched_wr_ent[second].bank))) begin
            fail("read-write same-bank matrix disagrees with the entry banks");
          end
        end
      end
      for (int first = 0; first < WR_ENTRIES; first++) begin
        if (!queue_sched_wr_ent[first].valid) continue;
        for (int second = 0; second < WR_ENTRIES; second++) begin
          if (queue_sched_wr_ent[second].valid && (queue_sched_wr_same[first][second] !=
                                                   (queue_sched_wr_ent[first].bank ==
                                                    queue_sched_wr_ent[second].bank))) begin
            fail("write same-bank matrix disagrees with the entry banks");
          end
        end
        count_same_bank_checks++;
      end
    end

    // Every entry this picker may select is closed to merging in this cycle
    for (int index = 0; index < WR_ENTRIES; index++) begin
      sched_queue_wr_closed[index] = queue_sched_wr_ent[index].valid;
    end

    // Two empty queues show nothing, and the entry the read takes is free
    if (fast_offer && (reads.size() + writes.size() + fill_entries.size() != 0)) begin
      fail("view shows an entry while both counts are zero");
    end

    if (!allow_read) reads.delete();
    if (!allow_write) writes.delete();
    if (!allow_fill) fill_entries.delete();

    take   = ($urandom_range(0, 99) < pick_percent);
    if (pick_on_unpin) begin
      take = u_dut.unpin_valid;
    end
    pick_q = '{valid: 1'b0, kind: PICK_READ, entry: 0, addr: '0};
    if (take && (reads.size() + writes.size() + fill_entries.size() != 0)) begin
      if (prefer_write && writes.size() != 0) begin
        kind  = PICK_WRITE;
        entry = writes[$urandom_range(0, writes.size()-1)];
      end else begin
        int unsigned choice;
        choice = $urandom_range(0, reads.size() + writes.size() + fill_entries.size() - 1);
        if (choice < reads.size()) begin
          kind  = PICK_READ;
          entry = reads[choice];
        end else if (choice < reads.size() + writes.size()) begin
          kind  = PICK_WRITE;
          entry = writes[choice-reads.size()];
        end else begin
          kind  = PICK_FILL;
          entry = fill_entries[choice-reads.size()-writes.size()];
        end
      end
      if (kind == PICK_READ) begin
        pick_notes[entry].delete();
        foreach (reads[index]) begin
          if (reads[index] != entry) begin
            pick_notes[entry].push_back('{entry: reads[index], sequence_number: 0,
                                        older: queue_sched_rd_older[entry][reads[index]]});
          end
        end
      end
      pick_q.valid = 1'b1;
      pick_q.kind = kind;
      pick_q.entry = entry;
      pick_q.addr = (kind == PICK_READ) ? view_addr(queue_sched_rd_ent[entry]) :
          view_addr(queue_sched_wr_ent[entry]);
    end
    pick_fast = 1'b0;
    if (take && fast_offer && allow_read && !pick_q.valid) begin
      pick_fast    = 1'b1;
      pick_q.valid = 1'b1;
      pick_q.kind  = PICK_READ;
      pick_q.entry = int'(queue_sched_rd_free);
      pick_q.addr  = request_fast_addr;
      count_fast_picks++;
    end
    sched_queue_pick.valid = pick_q.valid;
    sched_queue_pick.fast  = pick_fast;
    sched_queue_pick.src   = (pick_q.kind == PICK_READ) ? LMC_SRC_READ :
                             (pick_q.kind == PICK_WRITE) ? LMC_SRC_WRITE : LMC_SRC_FILL;
    sched_queue_pick.entry = LMC_WR_IDX_W'(pick_q.entry);
  endtask

  // Apply this cycle's row commands to the table
  task automatic update_table();
    if (sched_all_cmd.col.valid && sched_all_cmd.col.auto_pre) begin
      bank_open[{sched_all_cmd.col.layer, sched_all_cmd.col.bank}] = 1'b0;
    end
    for (int port = 0; port < 2; port++) begin
      lmc_row_cmd_t row_cmd;
      int           bank;
      row_cmd = sched_all_cmd.row[port];
      bank    = {row_cmd.layer, row_cmd.bank};
      if (row_cmd.valid) begin
        case (row_cmd.op)
          LMC_ROW_PRE, LMC_ROW_REFPB: bank_open[bank] = 1'b0;
          LMC_ROW_PREA, LMC_ROW_REFAB: begin
            for (int other = 0; other < LMC_BANKS_MAX; other++) begin
              if (row_cmd.all_layers || ((other / LMC_BANKS_PER_LAYER) == row_cmd.layer)) begin
                bank_open[other] = 1'b0;
              end
            end
          end
          default: ;
        endcase
      end
    end
    for (int port = 0; port < 2; port++) begin
      lmc_row_cmd_t row_cmd;
      row_cmd = sched_all_cmd.row[port];
      if (row_cmd.valid && (row_cmd.op == LMC_ROW_ACT)) begin
        bank_open[{row_cmd.layer, row_cmd.bank}] = 1'b1;
        bank_row[{row_cmd.layer, row_cmd.bank}]  = row_cmd.row;
      end
    end
  endtask

  // Coverage of internal paths, sampled from the design for reporting only
  int unsigned cover_copy_fill;
  int unsigned cover_rmw_merge;
  int unsigned cover_mirror_half;
  int unsigned cover_war_wait;
  int unsigned cover_waw_wait;
  int unsigned cover_merge;
  int unsigned cover_two_frees;

  always @(posedge clk) begin
    if (rst_n) begin
      cover_copy_fill <= cover_copy_fill + int'(u_dut.copy_grant);
      cover_rmw_merge <= cover_rmw_merge + int'(u_dut.enq_wr_merge && (u_dut.merge_rmw != '0));
      cover_mirror_half <= cover_mirror_half + int'(u_dut.mirror_go);
      cover_war_wait <= cover_war_wait + int'(u_dut.wr_alloc_valid && (u_dut.war_set != '0));
      cover_waw_wait <= cover_waw_wait + int'(u_dut.wr_alloc_valid && u_dut.wr_alloc_waw);
      cover_merge <= cover_merge + int'(u_dut.enq_wr_merge);
      cover_two_frees <= cover_two_frees + int'(u_dut.wr_issue_free && u_dut.wr_late_free);
    end
  end

  // One testbench cycle, driven at the falling edge
  bit running;
  int unsigned seed;
  bit verbose;

  always begin
    @(negedge clk);
    if (running) begin
      cycle++;
      check_outputs();
      check_ages();
      drive_inputs();
      #1;
      check_view_and_pick();
      update_table();
      if (cycle - last_progress > longint'(WATCHDOG)) begin
        fail("no progress within the watchdog window");
      end
    end
  end

  // Wait until the cycle process has finished one cycle
  task automatic step();
    @(negedge clk);
    #2;
  endtask

  task automatic run_cycles(int unsigned count);
    repeat (count) step();
  endtask

  function automatic bit quiet();
    return !request_active && (pending_requests.size() == 0) && (model.reads.size() == 0) &&
           (completions.size() == 0) && queue_seq_empty && !pick_q.valid && !issue_q.valid;
  endfunction

  // Let every queued request finish with a permissive scheduler
  task automatic drain(string name);
    longint start;
    allow_read        = 1'b1;
    allow_write       = 1'b1;
    allow_fill        = 1'b1;
    pick_percent      = 80;
    fwd_ready_percent = 80;
    start             = cycle;
    while (!quiet()) begin
      step();
      if (cycle - start > 20000) begin
        fail({name, ": queue did not drain"});
      end
    end
    run_cycles(4);
    if ((queue_sched_rd_count != '0) || (queue_sched_wr_count != '0)) begin
      fail({name, ": occupancy counts not zero after the queues drained"});
    end
    if (poison_events.size() != 0) begin
      fail({name, ": poison event with no host forward of its line"});
      poison_events.delete();
    end
    foreach (model.lines[key]) begin
      if (!line_equal(model.lines[key].dram, model.lines[key].latest())) begin
        $display("line %h", key);
        fail({name, ": DRAM differs from the last write after draining"});
      end
    end
  endtask

  task automatic send(lmc_req_t req);
    pending_requests.push_back(req);
  endtask

  task automatic wait_sent();
    while (request_active || (pending_requests.size() != 0)) begin
      step();
    end
  endtask

  task automatic default_policy();
    allow_read        = 1'b1;
    allow_write       = 1'b1;
    allow_fill        = 1'b1;
    prefer_write      = 1'b0;
    pick_percent      = 70;
    fwd_ready_percent = 80;
    row_cmd_percent   = 30;
    cpl_delay_min     = 4;
    cpl_delay_max     = 16;
    request_percent   = 80;
    random_traffic    = 1'b0;
    pick_on_unpin     = 1'b0;
  endtask

  function automatic lmc_dram_addr_t fixed_addr(int layer, int row, int col);
    lmc_dram_addr_t addr;
    addr            = '0;
    addr.layer      = 3'(layer);
    addr.bank_group = 2'd3;
    addr.row        = 16'(row);
    addr.col        = 6'(col);
    return addr;
  endfunction

  function automatic logic [LMC_AXI_STRB_WIDTH-1:0] word_bytes(int word, logic [7:0] bytes);
    logic [LMC_AXI_STRB_WIDTH-1:0] strb;
    strb            = '0;
    strb[word*8+:8] = bytes;
    return strb;
  endfunction


  // Directed cases
  task automatic case_begin(string name);
    $display("[%0d] case %s", cycle, name);
    default_policy();
  endtask

  task automatic expect_count(string name, int unsigned start_count, int unsigned end_count,
                              int unsigned least);
    if (end_count - start_count < least) begin
      fail({name, ": expected event did not happen"});
    end
  endtask

  // Back-to-back merges of partial bytes into one word
  task automatic case_merge_one_word();
    lmc_dram_addr_t addr;
    int unsigned    forwards;
    case_begin("merge_one_word");
    addr        = fixed_addr(0, 0, 10);
    allow_write = 1'b0;
    forwards    = count_forward;
    send(write_request(LMC_REQ_HOST_WR, addr, word_bytes(3, 8'h03)));
    send(write_request(LMC_REQ_HOST_WR, addr, word_bytes(3, 8'h0c)));
    send(write_request(LMC_REQ_HOST_WR, addr, word_bytes(3, 8'h30)));
    send(write_request(LMC_REQ_HOST_WR, addr, word_bytes(3, 8'hc1)));
    send(write_request(LMC_REQ_HOST_WR, addr, word_bytes(4, 8'hff) | word_bytes(3, 8'h02)));
    send(read_request(LMC_REQ_HOST_RD, addr));
    wait_sent();
    run_cycles(60);
    drain("merge_one_word");
    expect_count("merge_one_word", forwards, count_forward, 1);
  endtask

  // Partial writes to one line in the cycles around its write issue
  task automatic case_merge_at_issue();
    lmc_dram_addr_t addr;
    case_begin("merge_at_issue");
    addr         = fixed_addr(1, 0, 11);
    prefer_write = 1'b1;
    pick_percent = 100;
    for (int index = 0; index < 24; index++) begin
      logic [LMC_AXI_STRB_WIDTH-1:0] strb;
      strb = (index % 3 == 0) ? '1 : word_bytes(index % 8, 8'(1 << (index % 8)));
      send(write_request(LMC_REQ_HOST_WR, addr, strb));
      if (index % 5 == 4) begin
        send(read_request(LMC_REQ_HOST_RD, addr));
      end
    end
    wait_sent();
    drain("merge_at_issue");
  endtask

  // A partial write behind a full write pinned by a forward
  task automatic case_pinned_entry();
    lmc_dram_addr_t addr;
    int unsigned    forwards;
    case_begin("pinned_entry");
    addr              = fixed_addr(0, 1, 12);
    allow_write       = 1'b0;
    fwd_ready_percent = 0;
    forwards          = count_forward;
    send(write_request(LMC_REQ_HOST_WR, fixed_addr(1, 1, 20), '1));
    send(read_request(LMC_REQ_HOST_RD, fixed_addr(1, 1, 20)));
    send(write_request(LMC_REQ_HOST_WR, fixed_addr(1, 1, 21), '1));
    send(read_request(LMC_REQ_HOST_RD, fixed_addr(1, 1, 21)));
    send(write_request(LMC_REQ_HOST_WR, addr, '1));
    send(read_request(LMC_REQ_HOST_RD, addr));
    send(write_request(LMC_REQ_HOST_WR, addr, word_bytes(1, 8'h0f)));
    send(read_request(LMC_REQ_HOST_RD, addr));
    wait_sent();
    run_cycles(80);
    fwd_ready_percent = 100;
    run_cycles(20);
    allow_write = 1'b1;
    drain("pinned_entry");
    expect_count("pinned_entry", forwards, count_forward, 4);
  endtask

  // Reads after a narrow write and after a write with no strobe
  task automatic case_narrow_write_read();
    lmc_dram_addr_t addr;
    int unsigned    forwards;
    case_begin("narrow_write_read");
    addr        = fixed_addr(1, 0, 13);
    allow_write = 1'b0;
    forwards    = count_forward;
    send(write_request(LMC_REQ_HOST_WR, addr, word_bytes(0, 8'hff)));
    send(read_request(LMC_REQ_HOST_RD, addr));
    send(read_request(LMC_REQ_HOST_RD, addr));
    send(read_request(LMC_REQ_SCRUB_RD, addr));
    send(read_request(LMC_REQ_COPY_RD, addr));
    send(write_request(LMC_REQ_HOST_WR, fixed_addr(1, 0, 14), '0));
    send(read_request(LMC_REQ_HOST_RD, fixed_addr(1, 0, 14)));
    send(write_request(LMC_REQ_HOST_WR, fixed_addr(1, 0, 15), word_bytes(6, 8'h10)));
    send(read_request(LMC_REQ_COPY_RD, fixed_addr(1, 0, 15)));
    wait_sent();
    run_cycles(80);
    if (count_forward - forwards < 4) begin
      fail(
          "narrow_write_read: reads of partly written lines did not forward while writes were held");
    end
    drain("narrow_write_read");
    if (last_wline_mask[int'(addr)] != 8'b1111_1110) begin
      fail("narrow_write_read: DRAM did not receive word 0 alone");
    end
  endtask

  // Partial writes, then a write drain while their fills are in flight
  task automatic case_drain_with_fills();
    int unsigned fill_count;
    case_begin("drain_with_fills");
    allow_write   = 1'b0;
    cpl_delay_min = 40;
    cpl_delay_max = 60;
    fill_count    = count_fills;
    for (int index = 0; index < 8; index++) begin
      send(write_request(
           LMC_REQ_HOST_WR,
           fixed_addr(
               index % 2, 0, 24 + index
           ),
           word_bytes(
               index % 8, 8'h5a
           ) | word_bytes(
               (index + 3) % 8, 8'hff)
           ));
    end
    wait_sent();
    run_cycles(15);
    allow_write  = 1'b1;
    allow_read   = 1'b0;
    allow_fill   = 1'b0;
    prefer_write = 1'b1;
    pick_percent = 100;
    run_cycles(100);
    drain("drain_with_fills");
    expect_count("drain_with_fills", fill_count, count_fills, 8);
  endtask

  // Uncorrectable stored word under a partial write, then a full overwrite
  task automatic case_poison_fill();
    lmc_dram_addr_t addr;
    int unsigned    slverr;
    int unsigned    events;
    int unsigned    forwards;
    case_begin("poison_fill");
    addr   = fixed_addr(0, 0, 16);
    slverr = count_forward_slverr;
    events = count_poison_events;
    void'(model.line(addr));
    model.corrupt(addr, 2);
    allow_write = 1'b0;
    send(write_request(LMC_REQ_HOST_WR, addr, word_bytes(2, 8'h0f)));
    send(read_request(LMC_REQ_HOST_RD, addr));
    send(read_request(LMC_REQ_COPY_RD, addr));
    wait_sent();
    run_cycles(60);
    drain("poison_fill");
    expect_count("poison_fill", slverr, count_forward_slverr, 2);
    if (count_poison_events - events != 1) begin
      fail("poison_fill: expected one poison event, from the host forward only");
    end
    if (!model.lines[int'(addr)].dram.poison[2]) begin
      fail("poison_fill: poisoned word was not written as poisoned");
    end
    case_begin("poison_clear");
    forwards    = count_forward_slverr;
    allow_write = 1'b0;
    send(write_request(LMC_REQ_HOST_WR, addr, word_bytes(2, 8'hff)));
    send(read_request(LMC_REQ_HOST_RD, addr));
    wait_sent();
    run_cycles(40);
    drain("poison_clear");
    if (count_forward_slverr != forwards || model.lines[int'(addr)].dram.poison != '0) begin
      fail("poison_clear: a whole-word write did not clear poison");
    end
  endtask

  // Poison carried by a write entry, returned by a host forward and a copy forward
  task automatic case_poison_forward();
    lmc_dram_addr_t addr;
    lmc_req_t       copy_write;
    int unsigned    slverr;
    int unsigned    events;
    case_begin("poison_forward");
    addr   = fixed_addr(1, 0, 20);
    slverr = count_forward_slverr;
    events = count_poison_events;
    void'(model.line(addr));
    copy_write        = write_request(LMC_REQ_COPY_WR, addr, '1);
    copy_write.poison = 8'h24;
    allow_write       = 1'b0;
    send(copy_write);
    send(read_request(LMC_REQ_HOST_RD, addr));
    send(read_request(LMC_REQ_COPY_RD, addr));
    wait_sent();
    run_cycles(40);
    drain("poison_forward");
    expect_count("poison_forward", slverr, count_forward_slverr, 2);
    if (count_poison_events - events != 1) begin
      fail("poison_forward: expected one poison event, from the host forward only");
    end
  endtask

  // Scrub read meeting a queued write, and write-back after a host write
  task automatic case_scrub();
    lmc_dram_addr_t addr;
    int unsigned    drops;
    int unsigned    wlines;
    lmc_req_t       wb;
    case_begin("scrub_drop");
    addr        = fixed_addr(1, 1, 17);
    allow_write = 1'b0;
    drops       = count_scrub_drop;
    send(write_request(LMC_REQ_HOST_WR, addr, word_bytes(5, 8'hff)));
    send(read_request(LMC_REQ_SCRUB_RD, addr));
    wait_sent();
    run_cycles(20);
    drain("scrub_drop");
    expect_count("scrub_drop", drops, count_scrub_drop, 1);

    case_begin("scrub_write_back_drop");
    addr = fixed_addr(0, 1, 18);
    send(read_request(LMC_REQ_SCRUB_RD, addr));
    wait_sent();
    while (scrub_busy) begin
      step();
    end
    send(write_request(LMC_REQ_HOST_WR, addr, '1));
    wb      = write_request(LMC_REQ_SCRUB_WB, addr, word_bytes(0, 8'hff));
    wb.data = model.lines[int'(addr)].dram.data;
    send(wb);
    wait_sent();
    drain("scrub_write_back_drop");
    if (model.dropped_write_backs == 0) begin
      fail("scrub_write_back_drop: model kept a stale write-back");
    end

    case_begin("scrub_write_back");
    addr = fixed_addr(1, 1, 19);
    send(read_request(LMC_REQ_SCRUB_RD, addr));
    wait_sent();
    while (scrub_busy) begin
      step();
    end
    wlines  = count_wlines;
    wb      = write_request(LMC_REQ_SCRUB_WB, addr, word_bytes(1, 8'hff));
    wb.data = model.lines[int'(addr)].dram.data;
    send(wb);
    wait_sent();
    drain("scrub_write_back");
    expect_count("scrub_write_back", wlines, count_wlines, 1);
  endtask

  // A write-back with no scrub read in flight is dropped, also right after
  // the write-back of that read
  task automatic case_scrub_write_back_once();
    lmc_dram_addr_t addr;
    int unsigned    wlines;
    int unsigned    dropped;
    lmc_req_t       wb;
    case_begin("scrub_write_back_once");
    addr = fixed_addr(0, 1, 20);
    send(read_request(LMC_REQ_SCRUB_RD, addr));
    wait_sent();
    while (scrub_busy) begin
      step();
    end
    wlines  = count_wlines;
    dropped = model.dropped_write_backs;
    wb      = write_request(LMC_REQ_SCRUB_WB, addr, word_bytes(2, 8'hff));
    wb.data = model.lines[int'(addr)].dram.data;
    send(wb);
    wb.data = ~wb.data;
    send(wb);
    wait_sent();
    drain("scrub_write_back_once");
    if (model.dropped_write_backs != dropped + 1) begin
      fail("scrub_write_back_once: model kept the second write-back");
    end
    if (count_wlines != wlines + 1) begin
      fail("scrub_write_back_once: expected exactly one write line");
    end
  endtask

  // Age flags of entries whose requests waited before enqueue. Nothing is
  // picked until every entry has passed the cap.
  task automatic case_age_from_waited();
    int unsigned read_waits [7] = '{0, 1, 30, 63, 64, 65, 4095};
    int unsigned write_waits[4] = '{0, 40, 64, 100};
    int unsigned checks;
    case_begin("age_from_waited");
    allow_read       = 1'b0;
    allow_write      = 1'b0;
    allow_fill       = 1'b0;
    age_watch_enable = 1'b1;
    checks           = count_age_checks;
    foreach (read_waits[index]) begin
      lmc_req_t req;
      req        = read_request(LMC_REQ_HOST_RD, fixed_addr(0, 2, 40 + index));
      req.waited = LMC_WAIT_W'(read_waits[index]);
      send(req);
    end
    foreach (write_waits[index]) begin
      lmc_req_t req;
      req        = write_request(LMC_REQ_HOST_WR, fixed_addr(1, 2, 50 + index), '1);
      req.waited = LMC_WAIT_W'(write_waits[index]);
      send(req);
    end
    wait_sent();
    age_watch_enable = 1'b0;
    run_cycles(int'(cfg.sched.age_cap) + 4);
    age_watches.delete();
    drain("age_from_waited");
    if (count_age_checks - checks < ($size(read_waits) + $size(write_waits)) *
                                    int'(cfg.sched.age_cap)) begin
      fail("age_from_waited: too few age checks");
    end
  endtask

  // A full write queue holds writes back while reads still enter, until both queues hold 64
  task automatic case_full_queues();
    int unsigned accepted;
    case_begin("full_queues");
    pick_percent = 0;
    for (int index = 0; index < WR_ENTRIES; index++) begin
      send(write_request(LMC_REQ_HOST_WR, fixed_addr(index % 2, 2 + index / 64, index % 64), '1));
    end
    wait_sent();
    run_cycles(8);
    $display("[%0d] full_queues: write queue at %0d, read ready %0d, write ready %0d", cycle,
             queue_sched_wr_count, queue_map_rd_ready, queue_map_wr_ready);
    if (queue_map_wr_ready || !queue_map_rd_ready || (queue_sched_wr_count != 7'(WR_ENTRIES))) begin
      fail("full_queues: a full write queue did not leave reads free to enter");
    end
    for (int index = 0; index < RD_ENTRIES; index++) begin
      send(read_request(LMC_REQ_HOST_RD, fixed_addr(index % 2, 6 + index / 64, index % 64)));
    end
    wait_sent();
    run_cycles(8);
    $display("[%0d] full_queues: read queue at %0d, write queue at %0d", cycle,
             queue_sched_rd_count, queue_sched_wr_count);
    if (queue_map_rd_ready || (queue_sched_rd_count != 7'(RD_ENTRIES)) ||
        (queue_sched_wr_count != 7'(WR_ENTRIES))) begin
      fail("full_queues: both queues did not hold all their entries at once");
    end

    // A write and a read beyond the limits wait until entries free
    accepted = count_accepted;
    send(write_request(LMC_REQ_HOST_WR, fixed_addr(0, 9, 1), '1));
    send(read_request(LMC_REQ_HOST_RD, fixed_addr(1, 9, 2)));
    run_cycles(40);
    if (count_accepted != accepted) begin
      fail("full_queues: a request entered a full queue");
    end
    pick_percent = 70;
    wait_sent();
    drain("full_queues");
  endtask

  // An issue free and the late free of a pinned entry in one cycle
  task automatic case_two_frees();
    int unsigned seen;
    case_begin("two_frees");
    seen              = cover_two_frees;
    allow_write       = 1'b0;
    fwd_ready_percent = 0;

    // Fill the forward output so that the third forward keeps its entry pinned
    for (int line = 0; line < 3; line++) begin
      send(write_request(LMC_REQ_HOST_WR, fixed_addr(1, 4, 40 + line), '1));
      send(read_request(LMC_REQ_HOST_RD, fixed_addr(1, 4, 40 + line)));
    end
    wait_sent();
    run_cycles(10);

    // Issue every write, the pinned one included
    allow_read   = 1'b0;
    allow_write  = 1'b1;
    pick_percent = 100;
    run_cycles(20);
    if (queue_sched_wr_count != 7'd1) begin
      fail("two_frees: the pinned write is not the only write entry left");
    end

    // Queue one more write, then pick it in the cycle the pin goes
    pick_percent = 0;
    send(write_request(LMC_REQ_HOST_WR, fixed_addr(1, 4, 50), '1));
    wait_sent();
    run_cycles(4);
    pick_on_unpin     = 1'b1;
    fwd_ready_percent = 100;
    run_cycles(20);
    pick_on_unpin = 1'b0;
    $display("[%0d] two_frees: %0d cycles with two write frees", cycle, cover_two_frees - seen);
    if (cover_two_frees == seen) begin
      fail("two_frees: no cycle freed an issued entry and a pinned entry together");
    end
    drain("two_frees");
  endtask

  // Partial writes to one line in every cycle around its selection, under write drain
  task automatic case_merge_around_selection();
    int unsigned merges;
    int unsigned waits;
    case_begin("merge_around_selection");
    merges = cover_merge;
    waits  = cover_waw_wait;
    for (int offset = 0; offset < 8; offset++) begin
      lmc_dram_addr_t addr;
      addr         = fixed_addr(offset % 2, 5, offset);
      prefer_write = 1'b1;
      pick_percent = 100;
      for (int other = 0; other < 6; other++) begin
        send(write_request(LMC_REQ_HOST_WR, fixed_addr(offset % 2, 7, other), '1));
      end
      send(write_request(LMC_REQ_HOST_WR, addr, (offset < 4) ? '1 : word_bytes(0, 8'hff)));
      wait_sent();
      run_cycles(offset);
      for (int index = 0; index < 8; index++) begin
        send(write_request(LMC_REQ_HOST_WR, addr,
                           word_bytes((index + offset) % 8, 8'(8'h11 << (index % 4)))));
      end
      send(read_request(LMC_REQ_HOST_RD, addr));
      wait_sent();
      run_cycles(10);
    end
    drain("merge_around_selection");
    $display("[%0d] merge_around_selection: %0d merges, %0d new entries behind an older one",
             cycle, cover_merge - merges, cover_waw_wait - waits);
    if (cover_merge == merges || cover_waw_wait == waits) begin
      fail("merge_around_selection: merges and closed entries not both reached");
    end
  endtask

  // Mirror write to two rows
  task automatic case_mirror();
    lmc_dram_addr_t addr;
    lmc_dram_addr_t mirror_addr;
    lmc_req_t       req;
    case_begin("mirror");
    addr = fixed_addr(0, 0, 30);
    mirror_addr = addr;
    mirror_addr.row = 16'd9;
    allow_write = 1'b0;
    req = write_request(LMC_REQ_HOST_WR, addr, word_bytes(1, 8'hff) | word_bytes(7, 8'h3c));
    req.mirror = 1'b1;
    req.mirror_row = 16'd9;
    send(req);
    send(read_request(LMC_REQ_HOST_RD, mirror_addr));
    send(read_request(LMC_REQ_HOST_RD, addr));
    wait_sent();
    run_cycles(40);
    drain("mirror");
  endtask

  // Partial writes to a word in the cycles around its fill merge
  task automatic case_merge_after_fill();
    lmc_dram_addr_t addr;
    int unsigned    fill_count;
    case_begin("merge_after_fill");
    addr          = fixed_addr(1, 0, 31);
    allow_write   = 1'b0;
    cpl_delay_min = 20;
    cpl_delay_max = 20;
    fill_count    = count_fills;
    send(write_request(LMC_REQ_HOST_WR, addr, word_bytes(5, 8'h01)));
    wait_sent();
    while (count_fills == fill_count) begin
      step();
    end
    run_cycles(12);
    for (int index = 0; index < 16; index++) begin
      send(write_request(
           LMC_REQ_HOST_WR,
           addr,
           word_bytes(
               5, 8'(1 << (index % 8))
           ) | word_bytes(
               6, 8'(3 << (index % 7)))
           ));
    end
    send(read_request(LMC_REQ_HOST_RD, addr));
    wait_sent();
    run_cycles(20);
    drain("merge_after_fill");
  endtask

  // A pinned entry released after a newer entry of its line exists
  task automatic case_unpin_after_newer();
    lmc_dram_addr_t addr;
    case_begin("unpin_after_newer");
    addr              = fixed_addr(0, 1, 32);
    allow_write       = 1'b0;
    fwd_ready_percent = 0;
    send(write_request(LMC_REQ_HOST_WR, fixed_addr(1, 1, 33), '1));
    send(read_request(LMC_REQ_HOST_RD, fixed_addr(1, 1, 33)));
    send(write_request(LMC_REQ_HOST_WR, fixed_addr(1, 1, 34), '1));
    send(read_request(LMC_REQ_HOST_RD, fixed_addr(1, 1, 34)));
    send(write_request(LMC_REQ_HOST_WR, addr, '1));
    send(read_request(LMC_REQ_HOST_RD, addr));
    send(write_request(LMC_REQ_HOST_WR, addr, '1));
    wait_sent();
    run_cycles(30);
    fwd_ready_percent = 100;
    run_cycles(30);
    send(write_request(LMC_REQ_HOST_WR, addr, word_bytes(2, 8'h0f)));
    send(write_request(LMC_REQ_HOST_WR, addr, word_bytes(3, 8'hff)));
    send(read_request(LMC_REQ_HOST_RD, addr));
    wait_sent();
    run_cycles(30);
    drain("unpin_after_newer");
  endtask

  // A write behind an entry whose fill has not read DRAM yet
  task automatic case_fill_before_newer_write();
    lmc_dram_addr_t addr;
    case_begin("fill_before_newer_write");
    addr          = fixed_addr(1, 0, 35);
    allow_fill    = 1'b0;
    cpl_delay_min = 30;
    cpl_delay_max = 40;
    send(write_request(LMC_REQ_HOST_WR, addr, word_bytes(4, 8'h3c)));
    send(read_request(LMC_REQ_COPY_RD, addr));
    send(write_request(LMC_REQ_HOST_WR, addr, '1));
    send(read_request(LMC_REQ_HOST_RD, addr));
    wait_sent();
    prefer_write = 1'b1;
    pick_percent = 100;
    run_cycles(40);
    allow_fill = 1'b1;
    drain("fill_before_newer_write");
  endtask

  // A write to a line in each cycle around the selection of its entry
  task automatic case_select_race();
    case_begin("select_race");
    prefer_write = 1'b1;
    pick_percent = 100;
    for (int delay = 0; delay < 4; delay++) begin
      for (int kind = 0; kind < 3; kind++) begin
        lmc_dram_addr_t addr;
        addr = fixed_addr(delay % 2, 3, 36 + delay * 3 + kind);
        send(write_request(LMC_REQ_HOST_WR, addr, '1));
        wait_sent();
        run_cycles(delay);
        case (kind)
          0: send(write_request(LMC_REQ_HOST_WR, addr, '1));
          1: send(write_request(LMC_REQ_HOST_WR, addr, word_bytes(0, 8'h04)));
          default: send(write_request(LMC_REQ_HOST_WR, addr, word_bytes(0, 8'h01)));
        endcase
        send(read_request(LMC_REQ_HOST_RD, addr));
        wait_sent();
        run_cycles(6);
      end
    end
    drain("select_race");
  endtask

  // A fill-read of a selected line overtaken by a newer full write
  task automatic case_fill_overtaken();
    lmc_dram_addr_t addr;
    case_begin("fill_overtaken");
    addr         = fixed_addr(0, 3, 50);
    prefer_write = 1'b1;
    pick_percent = 100;
    send(write_request(LMC_REQ_HOST_WR, addr, word_bytes(0, 8'hff)));
    wait_sent();
    allow_read = 1'b0;
    allow_fill = 1'b0;
    send(read_request(LMC_REQ_HOST_RD, addr));
    send(write_request(LMC_REQ_HOST_WR, addr, '1));
    wait_sent();
    run_cycles(40);
    allow_read = 1'b1;
    allow_fill = 1'b1;
    drain("fill_overtaken");
  endtask

  // A full write arriving around the fill merge of a poisoned word
  task automatic case_write_during_fill_merge();
    case_begin("write_during_fill_merge");
    for (int delay = 0; delay < 4; delay++) begin
      lmc_dram_addr_t addr;
      int unsigned    fill_count;
      addr = fixed_addr(1, 3, 52 + delay);
      void'(model.line(addr));
      model.corrupt(addr, 0);
      cpl_delay_min = 10;
      cpl_delay_max = 10;
      allow_write   = 1'b0;
      fill_count    = count_fills;
      send(write_request(LMC_REQ_HOST_WR, addr, word_bytes(0, 8'h01)));
      wait_sent();
      while (count_fills == fill_count) begin
        step();
      end
      run_cycles(8 + delay);
      send(write_request(LMC_REQ_HOST_WR, addr, '1));
      send(read_request(LMC_REQ_HOST_RD, addr));
      wait_sent();
      run_cycles(10);
      drain("write_during_fill_merge");
      if (model.lines[int'(addr)].dram.poison != '0) begin
        fail("write_during_fill_merge: a full write left the word poisoned");
      end
    end
  endtask

  // A write behind several queued reads of its line waits for all of them
  task automatic case_war_many_reads();
    lmc_dram_addr_t addr;
    int unsigned    waits;
    int             counted;
    case_begin("war_many_reads");
    addr       = fixed_addr(0, 11, 3);
    allow_read = 1'b0;
    waits      = cover_war_wait;
    for (int index = 0; index < 5; index++) begin
      send(read_request(LMC_REQ_HOST_RD, addr));
    end
    send(write_request(LMC_REQ_HOST_WR, addr, '1));
    send(read_request(LMC_REQ_HOST_RD, addr));
    wait_sent();
    run_cycles(40);
    expect_count("war_many_reads", waits, cover_war_wait, 1);
    counted = 0;
    for (int entry = 0; entry < WR_ENTRIES; entry++) begin
      if (u_dut.wr_alloc[entry] && (u_dut.wr_addr[entry] == addr)) begin
        counted = int'(u_dut.wr_war_count[entry]);
      end
    end
    $display("[%0d] war_many_reads: the write waits for %0d reads", cycle, counted);
    if (counted != 5) begin
      fail("war_many_reads: the write does not wait for exactly its five older reads");
    end
    if (last_wline_mask.exists(int'(addr))) begin
      fail("war_many_reads: the write issued before its older reads");
    end
    allow_read = 1'b1;
    drain("war_many_reads");
    if (!last_wline_mask.exists(int'(addr))) begin
      fail("war_many_reads: the write never issued");
    end
  endtask

  task automatic run_directed_cases();
    case_merge_one_word();
    case_merge_at_issue();
    case_select_race();
    case_merge_around_selection();
    // Cases that hold writes back need room for every request they send
    if (WR_ENTRIES >= 8 && RD_ENTRIES >= 8) begin
      case_pinned_entry();
      case_narrow_write_read();
      case_drain_with_fills();
      case_poison_fill();
      case_poison_forward();
      case_scrub();
      case_mirror();
      case_merge_after_fill();
      case_unpin_after_newer();
      case_fill_before_newer_write();
      case_fill_overtaken();
      case_write_during_fill_merge();
      case_two_frees();
      case_scrub_write_back_once();
      case_age_from_waited();
      case_war_many_reads();
    end else begin
      $display("[%0d] cases that hold writes back are skipped below 8 entries", cycle);
    end
    case_full_queues();
  endtask

  // Main sequence
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = SEED;
    end
    void'($urandom(seed));
    verbose              = $test$plusargs("verbose");
    model                = new();
    cycle                = 0;
    rst_n                = 1'b0;
    cfg                  = '0;
    cfg.boot.layers_log2 = 2'd1;
    cfg.sched.age_cap    = 12'd64;
    map_queue_valid      = 1'b0;
    map_queue_req        = '0;
    sched_queue_pick     = '0;
    sched_queue_wr_closed = '0;
    sched_all_cmd        = '0;
    slot_all_cpl         = '0;
    host_queue_fwd_ready = 1'b1;
    bank_all_open        = '0;
    bank_all_open_row    = '0;
    pick_q               = '{valid: 1'b0, kind: PICK_READ, entry: 0, addr: '0};
    issue_q              = pick_q;
    default_policy();
    $display("tb_cmd_queue: %0d read and %0d write entries, seed %0d", RD_ENTRIES, WR_ENTRIES,
             seed);

    repeat (4) @(negedge clk);
    if (queue_map_rd_ready || queue_map_wr_ready) begin
      fail("ready asserted during reset");
    end
    rst_n         = 1'b1;
    last_progress = 0;
    running       = 1'b1;

    run_directed_cases();

    $display("[%0d] random traffic, %0d cycles", cycle, RANDOM_CYCLES);
    default_policy();
    random_traffic = 1'b1;
    for (int unsigned phase = 0; phase < RANDOM_CYCLES / 500; phase++) begin
      prefer_write      = (phase % 4 == 3);
      pick_percent      = (phase % 5 == 4) ? 10 : 70;
      fwd_ready_percent = (phase % 3 == 2) ? 20 : 85;
      row_cmd_percent   = 30;
      cpl_delay_min     = (phase % 6 == 5) ? 30 : 4;
      cpl_delay_max     = (phase % 6 == 5) ? 60 : 16;
      run_cycles(500);
      if (phase % 10 == 9) begin
        random_traffic = 1'b0;
        drain("random phase");
        corrupt_quiet_word();
        random_traffic = 1'b1;
        $display(
            "[%0d] random: %0d accepted, %0d forwards (%0d SLVERR), %0d DRAM reads, %0d fills, %0d write lines, %0d scrub drops",
            cycle, count_accepted, count_forward, count_forward_slverr, count_dram_reads,
            count_fills, count_wlines, count_scrub_drop);
      end
    end
    random_traffic = 1'b1;
    run_cycles(300);
    reset_in_traffic();
    run_cycles(2000);
    random_traffic = 1'b0;
    drain("after reset");

    $display("[%0d] merged organization, 3000 cycles", cycle);
    cfg.boot.merged = 1'b1;
    random_traffic  = 1'b1;
    run_cycles(3000);
    random_traffic = 1'b0;
    drain("random end");

    $display(
        "[%0d] totals: %0d accepted, %0d forwards (%0d SLVERR), %0d DRAM reads, %0d fills, %0d write lines, %0d scrub drops, %0d poison events, %0d dropped write-backs, %0d cycles with ready low",
        cycle, count_accepted, count_forward, count_forward_slverr, count_dram_reads, count_fills,
        count_wlines, count_scrub_drop, count_poison_events, model.dropped_write_backs,
        count_ready_low);
    $display("[%0d] %0d age order checks, %0d fast picks, %0d age flag checks, %0d same-bank rows checked",
             cycle, count_order_checks, count_fast_picks, count_age_checks, count_same_bank_checks);
    $display(
        "[%0d] covered: %0d copy fills, %0d merge read-modify-writes, %0d mirror halves, %0d write-after-read waits, %0d write-after-write waits",
        cycle, cover_copy_fill, cover_rmw_merge, cover_mirror_half, cover_war_wait, cover_waw_wait);
    if (count_forward == 0 || count_fills == 0 || count_scrub_drop == 0 || count_wlines == 0 ||
        count_order_checks == 0 || count_fast_picks == 0 || count_same_bank_checks == 0) begin
      fail("random traffic did not reach forwards, fills, scrub drops and writes");
    end
    $display("TEST PASSED");
    $finish;
  end

  // Core reset in mid-traffic: queued requests are lost, stored lines stay
  task automatic reset_in_traffic();
    $display("[%0d] reset under traffic", cycle);
    @(negedge clk);
    running          = 1'b0;
    rst_n            = 1'b0;
    map_queue_valid  = 1'b0;
    sched_queue_pick = '0;
    sched_queue_wr_closed = '0;
    sched_all_cmd    = '0;
    slot_all_cpl     = '0;
    repeat (3) begin
      @(negedge clk);
      if (queue_map_rd_ready || queue_map_wr_ready || queue_all_fwd.valid || queue_slot_wline.valid || queue_slot_rtag_valid) begin
        fail("outputs active during reset");
      end
    end
    foreach (model.lines[key]) begin
      line_history history;
      history = model.lines[key];
      history.versions.delete();
      history.versions.push_back(history.dram);
      history.dram_version = 0;
    end
    model.reads.delete();
    model.watch_valid = 1'b0;
    pending_requests.delete();
    completions.delete();
    request_active  = 1'b0;
    expect_ack      = 1'b0;
    fwd_was_waiting = 1'b0;
    scrub_busy      = 1'b0;
    scrub_wb_owed   = 1'b0;
    for (int tag = 0; tag < HOST_TAGS; tag++) host_tag_busy[tag] = 1'b0;
    for (int tag = 0; tag < COPY_TAGS; tag++) copy_tag_busy[tag] = 1'b0;
    for (int line = 0; line < FILL_LINES; line++) fills[line].valid = 1'b0;
    for (int entry = 0; entry < RD_ENTRIES; entry++) begin
      pick_notes[entry].delete();
      wait_notes[entry].delete();
    end
    pick_q = '{valid: 1'b0, kind: PICK_READ, entry: 0, addr: '0};
    issue_q = pick_q;
    rst_n = 1'b1;
    last_progress = cycle;

    // An access is offered in the first cycle after reset
    send(write_request(LMC_REQ_HOST_WR, random_addr(), '1));
    send(read_request(LMC_REQ_HOST_RD, random_addr()));
    running = 1'b1;
  endtask

  // Poison one stored word while the queue is empty
  task automatic corrupt_quiet_word();
    lmc_dram_addr_t addr;
    addr = random_addr();
    model.corrupt(addr, $urandom_range(0, LMC_WORDS - 1));
  endtask

endmodule
