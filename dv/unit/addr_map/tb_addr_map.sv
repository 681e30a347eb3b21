// Address map unit testbench

module tb_addr_map;
  import lmc_pkg::*;

  localparam int unsigned SPARE_ENTRIES   = LMC_SPARE_ENTRIES;
  localparam int unsigned COLUMNS         = 1 << LMC_COL_W;
  localparam int unsigned RESTART_LIMIT   = 4;
  localparam int unsigned COPY_READS_MAX  = LMC_COPY_SLOTS;
  localparam int unsigned SCRUB_WAIT_MAX  = 8;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned STALL_LIMIT     = 3_000;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #2 clk = !clk;

  // Device under test
  lmc_cfg_t                   cfg;
  lmc_host_rd_t               host_map_rd;
  logic                       host_map_rd_valid;
  logic                       map_host_rd_ready;
  lmc_host_wr_t               host_map_wr;
  logic                       host_map_wr_valid;
  logic                       map_host_wr_ready;
  lmc_int_req_t               scrub_map_req;
  logic                       scrub_map_valid;
  logic                       map_scrub_ready;
  lmc_int_req_t               seq_map_copy_req;
  logic                       seq_map_copy_valid;
  logic                       map_seq_copy_ready;
  lmc_copy_window_t           seq_map_copy_window;
  lmc_spare_wr_t              seq_map_spare_wr;
  lmc_spare_wr_t              regs_map_spare_wr;
  logic [LMC_SPARE_IDX_W-1:0] regs_map_spare_raddr;
  lmc_spare_ent_t             map_regs_spare_rdata;
  logic                       map_seq_copy_restart;
  logic [LMC_COL_W-1:0]       map_seq_restart_col;
  lmc_req_t                   map_queue_req;
  logic                       map_queue_valid;
  logic                       queue_map_rd_ready;
  logic                       queue_map_wr_ready;
  logic                       map_seq_idle;

  lmc_addr_map #(
    .SPARE_ENTRIES (SPARE_ENTRIES)
  ) u_dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cfg                  (cfg),
    .host_map_rd          (host_map_rd),
    .host_map_rd_valid    (host_map_rd_valid),
    .map_host_rd_ready    (map_host_rd_ready),
    .host_map_wr          (host_map_wr),
    .host_map_wr_valid    (host_map_wr_valid),
    .map_host_wr_ready    (map_host_wr_ready),
    .scrub_map_req        (scrub_map_req),
    .scrub_map_valid      (scrub_map_valid),
    .map_scrub_ready      (map_scrub_ready),
    .seq_map_copy_req     (seq_map_copy_req),
    .seq_map_copy_valid   (seq_map_copy_valid),
    .map_seq_copy_ready   (map_seq_copy_ready),
    .seq_map_copy_window  (seq_map_copy_window),
    .seq_map_spare_wr     (seq_map_spare_wr),
    .regs_map_spare_wr    (regs_map_spare_wr),
    .regs_map_spare_raddr (regs_map_spare_raddr),
    .map_regs_spare_rdata (map_regs_spare_rdata),
    .map_seq_copy_restart (map_seq_copy_restart),
    .map_seq_restart_col  (map_seq_restart_col),
    .map_queue_req        (map_queue_req),
    .map_queue_valid      (map_queue_valid),
    .queue_map_rd_ready   (queue_map_rd_ready),
    .queue_map_wr_ready   (queue_map_wr_ready),
    .map_seq_idle         (map_seq_idle)
  );

  // Fail with a reason
  int unsigned error_count;

  function automatic void fail(string reason);
    error_count++;
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endfunction

  function automatic bit is_read_kind(lmc_req_kind_e kind);
    return kind inside {LMC_REQ_HOST_RD, LMC_REQ_SCRUB_RD, LMC_REQ_COPY_RD};
  endfunction

  function automatic int unsigned chance(int unsigned range);
    return $urandom_range(range - 1, 0);
  endfunction

  // Reference model of the map, the sparing table and the copy window
  class map_model;
    lmc_boot_cfg_t  boot;
    lmc_map_cfg_t   map;
    lmc_spare_ent_t spare[SPARE_ENTRIES];
    bit             copied[COLUMNS];
    bit             read_in[COLUMNS];
    int unsigned    restarts[COLUMNS];

    function new();
      clear_table();
      clear_window();
    endfunction

    function void clear_table();
      foreach (spare[index]) spare[index] = '0;
    endfunction

    function void clear_window();
      foreach (copied[column]) begin
        copied[column]   = 1'b0;
        read_in[column]  = 1'b0;
        restarts[column] = 0;
      end
    endfunction

    // A destination bit copies the block bit its select names, else zero
    function bit pick(logic [LMC_BLOCK_W-1:0] block, logic [LMC_BLOCK_SEL_W-1:0] select);
      if (int'(select) >= LMC_BLOCK_W) return 1'b0;
      return block[select];
    endfunction

    function lmc_dram_addr_t map_block(logic [LMC_BLOCK_W-1:0] block);
      lmc_dram_addr_t addr;
      addr = '0;
      for (int index = 0; index < LMC_LAYER_W; index++) begin
        if (!boot.merged && index < int'(boot.layers_log2)) begin
          addr.layer[index] = pick(block, map.layer_sel[index]);
        end
      end
      for (int index = 0; index < LMC_BG_W; index++) begin
        addr.bank_group[index] = pick(block, map.bank_group_sel[index]);
      end
      for (int index = 0; index < LMC_BA_W; index++) begin
        addr.bank[index] = pick(block, map.bank_sel[index]);
      end
      for (int index = 0; index < LMC_ROW_W; index++) begin
        addr.row[index] = pick(block, map.row_sel[index]);
      end
      for (int index = 0; index < LMC_COL_W; index++) begin
        addr.col[index] = pick(block, map.col_sel[index]);
      end
      return addr;
    endfunction

    // The first valid entry naming the layer, bank and row replaces the row
    function lmc_dram_addr_t resolve(logic [LMC_BLOCK_W-1:0] block);
      lmc_dram_addr_t addr;
      addr = map_block(block);
      for (int index = 0; index < SPARE_ENTRIES; index++) begin
        if (spare[index].valid && spare[index].layer == addr.layer
            && spare[index].bank == {addr.bank_group, addr.bank}
            && spare[index].row == addr.row) begin
          addr.row = spare[index].spare_row;
          break;
        end
      end
      return addr;
    endfunction

    function bit in_window(lmc_copy_window_t window, lmc_dram_addr_t addr);
      return window.active && addr.layer == window.layer
             && {addr.bank_group, addr.bank} == window.bank && addr.row == window.row;
    endfunction

    function bit write_held(lmc_copy_window_t window, lmc_dram_addr_t addr);
      return in_window(window, addr) && !copied[addr.col] && restarts[addr.col] >= RESTART_LIMIT;
    endfunction

    // Build a block whose mapped fields equal the target, other bits random
    function logic [LMC_BLOCK_W-1:0] make_block(lmc_dram_addr_t target);
      logic [LMC_BLOCK_W-1:0] block;
      block = LMC_BLOCK_W'({$urandom(), $urandom()});
      for (int index = 0; index < LMC_ROW_W; index++) begin
        if (int'(map.row_sel[index]) < LMC_BLOCK_W) block[map.row_sel[index]] = target.row[index];
      end
      for (int index = 0; index < LMC_COL_W; index++) begin
        if (int'(map.col_sel[index]) < LMC_BLOCK_W) block[map.col_sel[index]] = target.col[index];
      end
      for (int index = 0; index < LMC_BG_W; index++) begin
        if (int'(map.bank_group_sel[index]) < LMC_BLOCK_W) begin
          block[map.bank_group_sel[index]] = target.bank_group[index];
        end
      end
      for (int index = 0; index < LMC_BA_W; index++) begin
        if (int'(map.bank_sel[index]) < LMC_BLOCK_W) block[map.bank_sel[index]] = target.bank[index];
      end
      for (int index = 0; index < LMC_LAYER_W; index++) begin
        if (int'(map.layer_sel[index]) < LMC_BLOCK_W && !boot.merged
            && index < int'(boot.layers_log2)) begin
          block[map.layer_sel[index]] = target.layer[index];
        end
      end
      return block;
    endfunction
  endclass

  // Copy engine: walks the row in order with up to four reads in flight
  class copy_engine;
    bit               running;
    bit               send_stale;
    lmc_copy_window_t window;
    int unsigned      next_read;
    int               data_wait[COLUMNS];
    bit               written[COLUMNS];
    bit               reading[COLUMNS];
    int unsigned      ready_writes[$];
    int unsigned      rereads[$];
    int unsigned      stale_writes[$];
    int unsigned      delay_max;
    bit               valid;
    bit               stale;
    bit               is_write;
    int unsigned      column;
    lmc_int_req_t     req;
    int unsigned      restarts_seen;
    int unsigned      stale_sent;

    function void start(lmc_dram_addr_t source, logic [LMC_ROW_W-1:0] spare_row, bit careless,
                        int unsigned delay);
      running     = 1'b1;
      send_stale  = careless;
      delay_max   = delay;
      window      = '0;
      window.active    = 1'b1;
      window.layer     = source.layer;
      window.bank      = {source.bank_group, source.bank};
      window.row       = source.row;
      window.spare_row = spare_row;
      next_read   = 0;
      valid       = 1'b0;
      ready_writes.delete();
      rereads.delete();
      stale_writes.delete();
      foreach (written[index]) begin
        written[index]   = 1'b0;
        reading[index]   = 1'b0;
        data_wait[index] = -1;
      end
    endfunction

    function void stop();
      running = 1'b0;
      valid   = 1'b0;
      window  = '0;
    endfunction

    function int unsigned in_flight();
      int unsigned count;
      count = 0;
      foreach (reading[index]) count += reading[index];
      return count;
    endfunction

    function bit finished();
      foreach (written[index]) if (!written[index]) return 1'b0;
      return !valid && stale_writes.size() == 0;
    endfunction

    function lmc_int_req_t build(int unsigned col, bit write);
      lmc_int_req_t request;
      request = '0;
      request.kind          = write ? LMC_REQ_COPY_WR : LMC_REQ_COPY_RD;
      request.use_dram_addr = 1'b1;
      request.dram_addr.layer      = window.layer;
      request.dram_addr.bank_group = window.bank[3:2];
      request.dram_addr.bank       = window.bank[1:0];
      request.dram_addr.row        = write ? window.spare_row : window.row;
      request.dram_addr.col        = LMC_COL_W'(col);
      request.tag                  = LMC_TAG_IDX_W'(col % COPY_READS_MAX);
      request.block                = LMC_BLOCK_W'({$urandom(), $urandom()});
      if (write) begin
        request.strb   = '1;
        request.poison = LMC_WORDS'($urandom());
        for (int word = 0; word < 16; word++) request.data[word*32 +: 32] = $urandom();
      end
      return request;
    endfunction

    // Advance one cycle after the handshakes of this edge
    function void step(bit accepted, bit restart, int unsigned restart_col);
      if (!running) return;
      if (valid && accepted) begin
        if (is_write && !stale) begin
          written[column] = 1'b1;
          reading[column] = 1'b0;
        end else if (!is_write) begin
          data_wait[column] = int'($urandom_range(delay_max, 1));
        end
        valid = 1'b0;
      end
      if (restart) begin
        restarts_seen++;
        written[restart_col]   = 1'b0;
        reading[restart_col]   = 1'b1;
        data_wait[restart_col] = -1;
        foreach (ready_writes[index]) begin
          if (ready_writes[index] == restart_col) begin
            ready_writes.delete(index);
            break;
          end
        end
        // A careless engine still writes the line it read before the restart
        if (send_stale && !(valid && is_write && column == restart_col)) begin
          stale_writes.push_back(restart_col);
        end
        if (valid && is_write && column == restart_col) stale = 1'b1;
        rereads.push_back(restart_col);
      end
      foreach (data_wait[index]) begin
        if (data_wait[index] > 0) begin
          data_wait[index]--;
          if (data_wait[index] == 0) begin
            data_wait[index] = -1;
            ready_writes.push_back(index);
          end
        end
      end
      if (!valid) begin
        stale = 1'b0;
        if (stale_writes.size() > 0) begin
          column = stale_writes.pop_front();
          is_write = 1'b1;
          valid = 1'b1;
          stale = 1'b1;
          stale_sent++;
        end else if (ready_writes.size() > 0) begin
          column = ready_writes.pop_front();
          is_write = 1'b1;
          valid = 1'b1;
        end else if (rereads.size() > 0) begin
          column = rereads.pop_front();
          is_write = 1'b0;
          valid = 1'b1;
        end else if (next_read < COLUMNS && in_flight() < COPY_READS_MAX) begin
          column = next_read;
          next_read++;
          reading[column] = 1'b1;
          is_write = 1'b0;
          valid = 1'b1;
        end
        if (valid) req = build(column, is_write);
      end
    endfunction

    // Oldest column with a read in flight, the one a hammering write aims at
    function int oldest_reading();
      foreach (reading[index]) if (reading[index] && !written[index]) return index;
      return -1;
    endfunction
  endclass

  map_model   model;
  copy_engine engine;
  lmc_req_t   expected[$];
  int unsigned expected_since[$];

  // Stimulus knobs
  int unsigned read_rate;
  int unsigned write_rate;
  int unsigned scrub_rate;
  int unsigned ready_rate;
  int unsigned read_ready_rate;
  int unsigned write_ready_rate;
  int unsigned hot_columns;
  int unsigned count_passed;
  int unsigned count_same_line_wait;
  int unsigned hot_rate;
  int unsigned table_write_rate;
  bit          hammer;
  lmc_dram_addr_t hot_rows[$];

  // Statistics
  int unsigned cycle;
  int unsigned count_out[8];
  int unsigned count_mirror;
  int unsigned count_restart;
  int unsigned count_held;
  int unsigned count_drop;
  int unsigned count_bypass;
  int unsigned count_spared;
  int unsigned count_readback;
  int unsigned scrub_wait;
  int unsigned scrub_wait_max;
  int unsigned read_wait;
  int unsigned write_wait;
  bit          restart_due;
  int unsigned restart_due_col;
  int unsigned copies_done;

  function automatic lmc_dram_addr_t pick_target();
    lmc_dram_addr_t target;
    target = hot_rows[$urandom_range(hot_rows.size() - 1, 0)];
    target.col = LMC_COL_W'($urandom_range(hot_columns - 1, 0));
    return target;
  endfunction

  function automatic logic [LMC_BLOCK_W-1:0] next_block();
    if (hot_rows.size() > 0 && chance(100) < hot_rate) return model.make_block(pick_target());
    return LMC_BLOCK_W'({$urandom(), $urandom()});
  endfunction

  // Compare a stage output with the model's expectation
  function automatic void check_output(lmc_req_t got, lmc_req_t want);
    string where;
    where = $sformatf("cycle %0d kind %s", cycle, want.kind.name());
    if (got.kind != want.kind) fail($sformatf("%s: kind %s", where, got.kind.name()));
    if (got.block != want.block) fail($sformatf("%s: block %h, expected %h", where, got.block,
                                                want.block));
    if (got.addr != want.addr) begin
      fail($sformatf("%s: addr %p, expected %p", where, got.addr, want.addr));
    end
    if (got.mirror != want.mirror) fail($sformatf("%s: mirror %0d", where, got.mirror));
    if (want.mirror && got.mirror_row != want.mirror_row) fail($sformatf("%s: mirror row", where));
    if (want.kind inside {LMC_REQ_HOST_RD, LMC_REQ_HOST_WR} && got.qos_high != want.qos_high) begin
      fail($sformatf("%s: qos", where));
    end
    if (want.kind inside {LMC_REQ_HOST_RD, LMC_REQ_SCRUB_RD, LMC_REQ_COPY_RD}
        && got.tag != want.tag) begin
      fail($sformatf("%s: tag %p, expected %p", where, got.tag, want.tag));
    end
    if (want.kind inside {LMC_REQ_HOST_WR, LMC_REQ_SCRUB_WB, LMC_REQ_COPY_WR}) begin
      if (got.strb != want.strb || got.data != want.data) fail($sformatf("%s: write data", where));
    end
    if (want.kind inside {LMC_REQ_SCRUB_WB, LMC_REQ_COPY_WR} && got.poison != want.poison) begin
      fail($sformatf("%s: poison", where));
    end
    if (got.waited != want.waited) fail($sformatf("%s: waited %0d, expected %0d", where, got.waited, want.waited));
  endfunction

  // Age a host request by the cycles it spent in the stage, saturating, while internal requests keep zero
  int unsigned count_waited_saturated;
  int unsigned waited_stage_max;

  function automatic lmc_req_t aged(lmc_req_t item, int unsigned since);
    longint unsigned total;
    if (!(item.kind inside {LMC_REQ_HOST_RD, LMC_REQ_HOST_WR})) return item;
    if (cycle - since > waited_stage_max) waited_stage_max = cycle - since;
    total = longint'(item.waited) + longint'(cycle - since);
    if (total >= (1 << LMC_WAIT_W)) begin
      total = (1 << LMC_WAIT_W) - 1;
      count_waited_saturated++;
    end
    item.waited = LMC_WAIT_W'(total);
    return item;
  endfunction

  // Pop an expected request with its arrival cycle
  function automatic lmc_req_t take_expected(int unsigned index);
    lmc_req_t item;
    item = aged(expected[index], expected_since[index]);
    expected.delete(index);
    expected_since.delete(index);
    return item;
  endfunction

  function automatic void push_expected(lmc_req_t item);
    expected.push_back(item);
    expected_since.push_back(cycle);
  endfunction

  // Lines a request touches, the spare row of a mirrored write included
  function automatic bit same_line(lmc_req_t first, lmc_req_t second);
    lmc_dram_addr_t first_spare;
    lmc_dram_addr_t second_spare;
    first_spare      = first.addr;
    first_spare.row  = first.mirror_row;
    second_spare     = second.addr;
    second_spare.row = second.mirror_row;
    return (first.addr == second.addr) || (first.mirror && first_spare == second.addr) ||
           (second.mirror && first.addr == second_spare) ||
           (first.mirror && second.mirror && first_spare == second_spare);
  endfunction

  // Take the output of this edge. The oldest request may go, or the next one
  // when the oldest waits and the two are of different directions and lines.
  // The oldest must go by the second cycle in which its direction is ready.
  bit head_ready_before;

  function automatic void check_handover();
    bit head_ready;
    bit next_ready;
    bit taken;
    bit may_pass;
    taken = map_queue_valid && (is_read_kind(map_queue_req.kind) ? queue_map_rd_ready :
                                                                  queue_map_wr_ready);
    if (expected.size() == 0) begin
      head_ready_before = 1'b0;
      return;
    end
    head_ready = is_read_kind(expected[0].kind) ? queue_map_rd_ready : queue_map_wr_ready;
    may_pass   = 1'b0;
    next_ready = 1'b0;
    if (expected.size() > 1) begin
      next_ready = is_read_kind(expected[1].kind) ? queue_map_rd_ready : queue_map_wr_ready;
      may_pass   = (is_read_kind(expected[0].kind) != is_read_kind(expected[1].kind)) &&
                   !same_line(expected[0], expected[1]);
      if (!head_ready && next_ready && same_line(expected[0], expected[1]) &&
          (is_read_kind(expected[0].kind) != is_read_kind(expected[1].kind))) begin
        count_same_line_wait++;
      end
    end
    // The two waiting requests differ in direction, so the direction names the one taken
    if (taken && (is_read_kind(map_queue_req.kind) == is_read_kind(expected[0].kind))) begin
      count_out[int'(expected[0].kind)]++;
      check_output(map_queue_req, take_expected(0));
      head_ready_before = 1'b0;
    end else if (taken && may_pass) begin
      count_out[int'(expected[1].kind)]++;
      count_passed++;
      check_output(map_queue_req, take_expected(1));
      if (head_ready && head_ready_before) begin
        fail($sformatf("cycle %0d: oldest request passed in its second ready cycle", cycle));
      end
      head_ready_before |= head_ready;
    end else if (taken) begin
      check_output(map_queue_req, aged(expected[0], expected_since[0]));
      fail($sformatf("cycle %0d: request handed over out of order", cycle));
    end else begin
      if (head_ready && head_ready_before) begin
        fail($sformatf("cycle %0d: oldest request not handed over in its second ready cycle", cycle));
      end
      head_ready_before |= head_ready;
    end
  endfunction

  // Predict what an accepted request becomes
  function automatic void accept_host_read(lmc_host_rd_t request);
    lmc_req_t item;
    item = '0;
    item.kind      = LMC_REQ_HOST_RD;
    item.block     = request.block;
    item.addr      = model.resolve(request.block);
    item.qos_high  = request.qos_high;
    item.tag.kind  = LMC_RET_HOST;
    item.tag.index = request.tag;
    item.waited    = request.waited;
    if (item.addr.row != model.map_block(request.block).row) count_spared++;
    push_expected(item);
  endfunction

  function automatic void accept_host_write(lmc_host_wr_t request, lmc_copy_window_t window);
    lmc_req_t       item;
    lmc_dram_addr_t addr;
    addr = model.resolve(request.block);
    item = '0;
    item.kind     = LMC_REQ_HOST_WR;
    item.block    = request.block;
    item.addr     = addr;
    item.qos_high = request.qos_high;
    item.strb     = request.strb;
    item.data     = request.data;
    item.waited   = request.waited;
    if (model.in_window(window, addr)) begin
      if (model.copied[addr.col]) begin
        item.mirror     = 1'b1;
        item.mirror_row = window.spare_row;
        count_mirror++;
      end else if (model.restarts[addr.col] >= RESTART_LIMIT) begin
        fail($sformatf("cycle %0d: write to column %0d taken while held", cycle, addr.col));
      end else if (model.read_in[addr.col]) begin
        model.read_in[addr.col] = 1'b0;
        model.restarts[addr.col]++;
        restart_due     = 1'b1;
        restart_due_col = int'(addr.col);
        count_restart++;
      end
    end
    push_expected(item);
  endfunction

  function automatic void accept_internal(lmc_int_req_t request, lmc_copy_window_t window);
    lmc_req_t       item;
    lmc_dram_addr_t addr;
    bit             drop;
    addr = request.use_dram_addr ? request.dram_addr : model.resolve(request.block);
    drop = 1'b0;
    item = '0;
    item.kind      = request.kind;
    item.block     = request.block;
    item.addr      = addr;
    item.tag.index = request.tag;
    item.tag.kind  = (request.kind inside {LMC_REQ_COPY_RD, LMC_REQ_COPY_WR})
                     ? LMC_RET_COPY : LMC_RET_SCRUB;
    item.strb      = request.strb;
    item.data      = request.data;
    item.poison    = request.poison;
    if (window.active) begin
      case (request.kind)
        LMC_REQ_COPY_RD: model.read_in[addr.col] = 1'b1;
        LMC_REQ_COPY_WR: begin
          if (model.read_in[addr.col]) begin
            model.read_in[addr.col] = 1'b0;
            model.copied[addr.col]  = 1'b1;
          end else begin
            drop = 1'b1;
          end
        end
        LMC_REQ_SCRUB_WB: drop = model.in_window(window, addr);
        default: ;
      endcase
    end
    if (drop) begin
      count_drop++;
    end else begin
      push_expected(item);
    end
  endfunction

  // Pending requests of every source
  bit           read_pending;
  lmc_host_rd_t read_req;
  bit           write_pending;
  lmc_host_wr_t write_req;
  bit           scrub_pending;
  lmc_int_req_t scrub_req;
  int unsigned  swap_index;
  int unsigned  table_clear_next = SPARE_ENTRIES;

  // Wait counts of arriving host requests, some close to saturation
  function automatic logic [LMC_WAIT_W-1:0] random_waited();
    case (chance(4))
      0:       return LMC_WAIT_W'($urandom_range(8, 1));
      1:       return '1 - LMC_WAIT_W'($urandom_range(8, 0));
      default: return LMC_WAIT_W'($urandom());
    endcase
  endfunction

  function automatic lmc_host_wr_t new_write(logic [LMC_BLOCK_W-1:0] block);
    lmc_host_wr_t request;
    request.block    = block;
    request.qos_high = 1'($urandom());
    request.strb     = {$urandom(), $urandom()};
    request.waited   = random_waited();
    for (int word = 0; word < 16; word++) request.data[word*32 +: 32] = $urandom();
    return request;
  endfunction

  function automatic logic [LMC_BLOCK_W-1:0] hammer_block();
    lmc_dram_addr_t target;
    int             column;
    column = engine.oldest_reading();
    if (!engine.running || column < 0) return next_block();
    target = '0;
    target.layer      = engine.window.layer;
    target.bank_group = engine.window.bank[3:2];
    target.bank       = engine.window.bank[1:0];
    target.row        = engine.window.row;
    target.col        = LMC_COL_W'(column);
    return model.make_block(target);
  endfunction

  // Sample every handshake of this edge, update the model, then drive the next cycle
  always @(posedge clk) begin
    lmc_copy_window_t window_now;
    bit               write_held_now;
    lmc_dram_addr_t   write_addr;
    cycle++;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog: test did not finish");
    window_now = seq_map_copy_window;
    if (!rst_n) begin
      expected.delete();
      expected_since.delete();
      head_ready_before = 1'b0;
      restart_due = 1'b0;
    end else begin
      // Output handshake
      if (map_queue_valid && expected.size() == 0) fail($sformatf("cycle %0d: spurious output", cycle));
      if (!map_queue_valid && expected.size() > 0) fail($sformatf("cycle %0d: output lost", cycle));
      if (map_queue_valid != !map_seq_idle) fail("map_seq_idle disagrees with the output register");
      if (expected.size() > 2) fail($sformatf("cycle %0d: more than two requests in the stage", cycle));
      check_handover();

      // Restart pulse of the request taken one cycle ago
      if (map_seq_copy_restart != restart_due) begin
        fail($sformatf("cycle %0d: restart pulse %0d, expected %0d", cycle, map_seq_copy_restart,
                       restart_due));
      end
      if (restart_due && map_seq_restart_col != LMC_COL_W'(restart_due_col)) begin
        fail($sformatf("cycle %0d: restart column %0d, expected %0d", cycle, map_seq_restart_col,
                       restart_due_col));
      end
      restart_due = 1'b0;

      // Window state follows the window register
      if (!window_now.active) model.clear_window();

      // Held writes and the copy bypass
      write_addr     = model.resolve(host_map_wr.block);
      write_held_now = host_map_wr_valid && model.write_held(window_now, write_addr);
      if (write_held_now) count_held++;
      if (write_held_now && seq_map_copy_valid && map_seq_copy_ready) count_bypass++;

      // Input handshakes, at most one
      if ((host_map_rd_valid && map_host_rd_ready) + (host_map_wr_valid && map_host_wr_ready)
          + (scrub_map_valid && map_scrub_ready) + (seq_map_copy_valid && map_seq_copy_ready) > 1) begin
        fail($sformatf("cycle %0d: more than one request taken", cycle));
      end
      if (host_map_rd_valid && map_host_rd_ready) accept_host_read(host_map_rd);
      if (host_map_wr_valid && map_host_wr_ready) begin
        if (write_held_now) fail($sformatf("cycle %0d: held write taken", cycle));
        accept_host_write(host_map_wr, window_now);
      end
      if (scrub_map_valid && map_scrub_ready) accept_internal(scrub_map_req, window_now);
      if (seq_map_copy_valid && map_seq_copy_ready) accept_internal(seq_map_copy_req, window_now);

      // Sparing table read back, then this edge's writes
      if (map_regs_spare_rdata != model.spare[regs_map_spare_raddr]) begin
        fail($sformatf("cycle %0d: table read back of entry %0d", cycle, regs_map_spare_raddr));
      end
      count_readback++;
      if (seq_map_spare_wr.valid) begin
        model.spare[seq_map_spare_wr.index] = seq_map_spare_wr.entry;
      end
      if (regs_map_spare_wr.valid && !(seq_map_spare_wr.valid
                                       && seq_map_spare_wr.index == regs_map_spare_wr.index)) begin
        model.spare[regs_map_spare_wr.index] = regs_map_spare_wr.entry;
      end
    end

    // Source bookkeeping
    if (host_map_rd_valid && map_host_rd_ready) read_pending = 1'b0;
    if (host_map_wr_valid && map_host_wr_ready) write_pending = 1'b0;
    if (scrub_map_valid && map_scrub_ready) scrub_pending = 1'b0;
    read_wait  = read_pending ? read_wait + 1 : 0;
    write_wait = write_pending ? write_wait + 1 : 0;
    scrub_wait = scrub_pending ? scrub_wait + 1 : 0;
    if (read_wait > STALL_LIMIT) fail("host read stalled");
    if (write_wait > STALL_LIMIT) fail("host write stalled, a held write never released");
    if (scrub_wait > STALL_LIMIT) fail("scrub request stalled");
    if (scrub_wait > scrub_wait_max) scrub_wait_max = scrub_wait;
    engine.step(seq_map_copy_valid && map_seq_copy_ready && rst_n, map_seq_copy_restart && rst_n,
                int'(map_seq_restart_col));

    // Finish a copy with the atomic table swap
    regs_map_spare_wr <= '0;
    seq_map_spare_wr  <= '0;
    if (engine.running && engine.finished()) begin
      lmc_spare_wr_t swap;
      swap.valid           = 1'b1;
      swap.index           = LMC_SPARE_IDX_W'(swap_index);
      swap.entry.valid     = 1'b1;
      swap.entry.layer     = engine.window.layer;
      swap.entry.bank      = engine.window.bank;
      swap.entry.row       = engine.window.row;
      swap.entry.spare_row = engine.window.spare_row;
      seq_map_spare_wr <= swap;
      engine.stop();
      copies_done++;
    end else if (table_clear_next < SPARE_ENTRIES) begin
      lmc_spare_wr_t write;
      write       = '0;
      write.valid = 1'b1;
      write.index = LMC_SPARE_IDX_W'(table_clear_next);
      regs_map_spare_wr <= write;
      table_clear_next++;
    end else if (table_write_rate > 0 && chance(1000) < table_write_rate) begin
      lmc_spare_wr_t write;
      lmc_dram_addr_t target;
      target = (hot_rows.size() > 0) ? pick_target() : '0;
      write.valid           = 1'b1;
      write.index           = LMC_SPARE_IDX_W'($urandom());
      write.entry.valid     = 1'($urandom());
      write.entry.layer     = target.layer;
      write.entry.bank      = {target.bank_group, target.bank};
      write.entry.row       = target.row;
      write.entry.spare_row = LMC_ROW_W'($urandom());
      regs_map_spare_wr <= write;
    end
    regs_map_spare_raddr <= LMC_SPARE_IDX_W'($urandom());

    // New requests
    if (!read_pending && chance(100) < read_rate) begin
      read_pending = 1'b1;
      read_req.block    = next_block();
      read_req.id       = LMC_AXI_ID_WIDTH'($urandom());
      read_req.qos_high = 1'($urandom());
      read_req.tag      = LMC_TAG_IDX_W'($urandom());
      read_req.waited   = random_waited();
    end
    if (!write_pending && chance(100) < write_rate) begin
      write_pending = 1'b1;
      write_req = new_write((hammer && chance(4) != 0) ? hammer_block() : next_block());
    end
    if (!scrub_pending && chance(100) < scrub_rate) begin
      scrub_pending = 1'b1;
      scrub_req = '0;
      scrub_req.kind  = (chance(2) != 0) ? LMC_REQ_SCRUB_WB : LMC_REQ_SCRUB_RD;
      scrub_req.block = next_block();
      scrub_req.tag   = LMC_TAG_IDX_W'($urandom());
      if (chance(8) == 0) begin
        scrub_req.use_dram_addr = 1'b1;
        scrub_req.dram_addr     = (hot_rows.size() > 0) ? pick_target() : '0;
      end
      if (scrub_req.kind == LMC_REQ_SCRUB_WB) begin
        scrub_req.strb   = {$urandom(), $urandom()};
        scrub_req.poison = LMC_WORDS'($urandom());
        for (int word = 0; word < 16; word++) scrub_req.data[word*32 +: 32] = $urandom();
      end
    end
    if (!rst_n) begin
      read_pending  = 1'b0;
      write_pending = 1'b0;
      scrub_pending = 1'b0;
    end

    host_map_rd_valid   <= read_pending;
    host_map_rd         <= read_req;
    host_map_wr_valid   <= write_pending;
    host_map_wr         <= write_req;
    scrub_map_valid     <= scrub_pending;
    scrub_map_req       <= scrub_req;
    seq_map_copy_valid  <= engine.valid;
    seq_map_copy_req    <= engine.req;
    seq_map_copy_window <= engine.window;
    queue_map_rd_ready  <= chance(100) < read_ready_rate;
    queue_map_wr_ready  <= chance(100) < write_ready_rate;
  end

  // Random map configuration with distinct selects, some fields unused
  function automatic void random_config(bit merged, logic [1:0] layers_log2, bit spoil);
    int unsigned order[LMC_BLOCK_W];
    int unsigned next;
    foreach (order[index]) order[index] = index;
    order.shuffle();
    next = 0;
    cfg = '0;
    cfg.boot.merged      = merged;
    cfg.boot.layers_log2 = layers_log2;
    for (int index = 0; index < LMC_COL_W; index++) cfg.map.col_sel[index] = 6'(order[next++]);
    for (int index = 0; index < LMC_BA_W; index++) cfg.map.bank_sel[index] = 6'(order[next++]);
    for (int index = 0; index < LMC_BG_W; index++) cfg.map.bank_group_sel[index] = 6'(order[next++]);
    for (int index = 0; index < LMC_LAYER_W; index++) begin
      cfg.map.layer_sel[index] = LMC_MAP_SEL_ZERO;
      if (index < int'(layers_log2)) cfg.map.layer_sel[index] = 6'(order[next++]);
    end
    for (int index = 0; index < LMC_ROW_W; index++) begin
      cfg.map.row_sel[index] = LMC_MAP_SEL_ZERO;
      if (index < 14) cfg.map.row_sel[index] = 6'(order[next++]);
    end
    cfg.map.capacity_log2 = 6'd30;
    if (spoil) begin
      // A select past the block width and a layer select on an unused layer bit both give zero
      cfg.map.row_sel[13]  = 6'd40;
      cfg.map.layer_sel[2] = 6'(order[0]);
      cfg.map.col_sel[5]   = cfg.map.row_sel[0];
    end
    model.boot = cfg.boot;
    model.map  = cfg.map;
  endfunction

  task automatic run_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    engine.stop();
    model.clear_table();
    model.clear_window();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Wait for a copy to finish its swap
  task automatic wait_copy(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (engine.running) begin
      @(posedge clk);
      waited++;
      if (waited > limit) fail("copy did not finish");
    end
    run_cycles(4);
  endtask

  // Invalidate every table entry through the register port
  task automatic clear_table();
    @(negedge clk);
    table_clear_next = 0;
    while (table_clear_next < SPARE_ENTRIES) @(negedge clk);
    @(negedge clk);
  endtask

  task automatic start_copy(bit stale, int unsigned delay);
    lmc_dram_addr_t source;
    source = hot_rows[0];
    @(negedge clk);
    engine.start(source, LMC_ROW_W'($urandom()), stale, delay);
    swap_index = $urandom_range(SPARE_ENTRIES - 1, 0);
  endtask

  // Traffic to a few hot rows so that sparing and the window get hit
  function automatic void pick_hot_rows(int unsigned count);
    lmc_dram_addr_t row;
    hot_rows.delete();
    repeat (count) begin
      row = model.map_block(LMC_BLOCK_W'({$urandom(), $urandom()}));
      hot_rows.push_back(row);
    end
  endfunction

  task automatic set_traffic(int unsigned read, int unsigned write, int unsigned scrub,
                             int unsigned ready, int unsigned hot);
    read_rate  = read;
    write_rate = write;
    scrub_rate = scrub;
    ready_rate       = ready;
    read_ready_rate  = ready;
    write_ready_rate = ready;
    hot_rate   = hot;
  endtask

  function automatic void check_counts(string phase);
    $display("  %s: reads %0d writes %0d scrub %0d/%0d copy %0d/%0d mirror %0d restart %0d held %0d bypass %0d drop %0d",
             phase, count_out[int'(LMC_REQ_HOST_RD)], count_out[int'(LMC_REQ_HOST_WR)],
             count_out[int'(LMC_REQ_SCRUB_RD)], count_out[int'(LMC_REQ_SCRUB_WB)],
             count_out[int'(LMC_REQ_COPY_RD)], count_out[int'(LMC_REQ_COPY_WR)], count_mirror,
             count_restart, count_held, count_bypass, count_drop);
  endfunction

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_addr_map: seed %0d", seed);
    model  = new();
    engine = new();
    foreach (count_out[kind]) count_out[kind] = 0;
    hot_columns = 1 << LMC_COL_W;
    set_traffic(0, 0, 0, 100, 0);
    table_write_rate = 0;
    random_config(1'b0, 2'd2, 1'b0);
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Plain traffic through every map configuration
    $display("phase 1: random traffic, every organization");
    for (int config_index = 0; config_index < 8; config_index++) begin
      @(negedge clk);
      random_config(config_index[0], 2'(1 + config_index % 3), config_index == 5);
      pick_hot_rows(4);
      set_traffic(70, 70, 20, 70, 50);
      table_write_rate = 30;
      run_cycles(3000);
      set_traffic(0, 0, 0, 100, 0);
      table_write_rate = 0;
      run_cycles(20);
    end
    check_counts("random");
    $display("  reads sent to a spare row %0d", count_spared);
    if (count_spared == 0) fail("no read was spared");

    // Live copies with host writes into the source row
    $display("phase 2: copy windows, mirror, restart and stale copy writes");
    random_config(1'b0, 2'd2, 1'b0);
    for (int copy_index = 0; copy_index < 6; copy_index++) begin
      clear_table();
      pick_hot_rows(1 + copy_index % 2);
      set_traffic(40, 70, 10, 80, 90);
      start_copy(copy_index[0], 8 + 8 * copy_index);
      wait_copy(60_000);
    end
    check_counts("copy");
    if (count_mirror == 0 || count_restart == 0 || count_drop == 0) fail("copy window cases not reached");

    // Writes hammering the column in flight until it holds, copy passing the held write
    $display("phase 3: hold after %0d restarts and copy bypass", RESTART_LIMIT);
    for (int copy_index = 0; copy_index < 4; copy_index++) begin
      clear_table();
      pick_hot_rows(1);
      hammer = 1'b1;
      set_traffic(50, 100, 10, 90, 90);
      start_copy(copy_index[0], 30);
      wait_copy(100_000);
      hammer = 1'b0;
    end
    check_counts("hold");
    if (count_held == 0 || count_bypass == 0) fail("no write was held, or no copy passed a held write");

    // Merged organization with eight layers during a copy
    $display("phase 4: merged organization copy");
    @(negedge clk);
    random_config(1'b1, 2'd3, 1'b0);
    clear_table();
    pick_hot_rows(2);
    set_traffic(50, 60, 20, 60, 80);
    start_copy(1'b1, 12);
    wait_copy(60_000);

    // Scrub under saturating host traffic
    $display("phase 5: scrub against saturated host traffic");
    set_traffic(100, 100, 100, 100, 30);
    run_cycles(50);
    scrub_wait_max = 0;
    run_cycles(3000);
    $display("  longest scrub wait %0d cycles", scrub_wait_max);
    if (scrub_wait_max > SCRUB_WAIT_MAX + 1) fail("scrub waited longer than its bound");

    // Reset under traffic, with a copy running, then requests in the first cycle
    $display("phase 6: reset under traffic");
    set_traffic(80, 80, 30, 70, 60);
    start_copy(1'b0, 8);
    run_cycles(500);
    apply_reset(3);
    run_cycles(2000);
    apply_reset(1);
    set_traffic(100, 100, 50, 100, 60);
    run_cycles(2000);

    // One direction full for a while, the other flowing past it
    $display("phase 7: one direction full, same-line requests behind a held one");
    @(negedge clk);
    random_config(1'b0, 2'd2, 1'b0);
    clear_table();
    pick_hot_rows(1);
    hot_columns = 2;
    for (int round = 0; round < 8; round++) begin
      int unsigned reads_before;
      int unsigned writes_before;
      int unsigned waits_before;
      // Empty the stage first, so that no request that has already seen its direction ready blocks the round
      set_traffic(0, 0, 0, 100, 90);
      run_cycles(8);
      set_traffic(60, 60, 10, 80, 90);
      if (round[0]) read_ready_rate = 0;
      else write_ready_rate = 0;
      reads_before  = count_out[int'(LMC_REQ_HOST_RD)];
      writes_before = count_out[int'(LMC_REQ_HOST_WR)];
      waits_before  = count_same_line_wait;
      run_cycles(400);
      // A same-line request behind the held one may rightly stop its direction
      if ((round[0] ? (count_out[int'(LMC_REQ_HOST_WR)] == writes_before) :
                      (count_out[int'(LMC_REQ_HOST_RD)] == reads_before)) &&
          (count_same_line_wait == waits_before)) begin
        fail("requests of the free direction did not pass a full one");
      end
      set_traffic(60, 60, 10, 80, 90);
      run_cycles(200);
    end
    hot_columns = 1 << LMC_COL_W;
    $display("  passed %0d, same-line waits %0d", count_passed, count_same_line_wait);
    if (count_passed == 0 || count_same_line_wait == 0) fail("passing cases not reached");

    // Drain
    set_traffic(0, 0, 0, 100, 0);
    run_cycles(50);
    if (expected.size() != 0) fail("requests left in the stage");
    check_counts("total");
    $display("  host requests with a saturated wait %0d, longest stay in the stage %0d cycles",
             count_waited_saturated, waited_stage_max);
    if (count_waited_saturated == 0) fail("no host request reached the saturated wait");
    $display("  copies %0d, stale copy writes sent %0d, restarts seen %0d, table reads %0d",
             copies_done, engine.stale_sent, engine.restarts_seen, count_readback);
    if (error_count == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
