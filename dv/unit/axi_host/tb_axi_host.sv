// Host port unit testbench

module tb_axi_host;
  import lmc_pkg::*;

  localparam int unsigned TAGS            = LMC_HOST_READS;
  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned STALL_LIMIT     = 20_000;
  localparam int unsigned LINE_BYTES      = LMC_LINE_BYTES;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #2 clk = !clk;

  // Device under test
  lmc_cfg_t                        cfg;
  logic [LMC_AXI_ID_WIDTH-1:0]     axi_awid;
  logic [LMC_AXI_ADDR_WIDTH-1:0]   axi_awaddr;
  logic [7:0]                      axi_awlen;
  logic [2:0]                      axi_awsize;
  logic [1:0]                      axi_awburst;
  logic                            axi_awlock;
  logic [3:0]                      axi_awcache;
  logic [2:0]                      axi_awprot;
  logic [3:0]                      axi_awqos;
  logic                            axi_awvalid;
  logic                            axi_awready;
  logic [LMC_AXI_DATA_WIDTH-1:0]   axi_wdata;
  logic [LMC_AXI_STRB_WIDTH-1:0]   axi_wstrb;
  logic                            axi_wlast;
  logic                            axi_wvalid;
  logic                            axi_wready;
  logic [LMC_AXI_ID_WIDTH-1:0]     axi_bid;
  logic [1:0]                      axi_bresp;
  logic                            axi_bvalid;
  logic                            axi_bready;
  logic [LMC_AXI_ID_WIDTH-1:0]     axi_arid;
  logic [LMC_AXI_ADDR_WIDTH-1:0]   axi_araddr;
  logic [7:0]                      axi_arlen;
  logic [2:0]                      axi_arsize;
  logic [1:0]                      axi_arburst;
  logic                            axi_arlock;
  logic [3:0]                      axi_arcache;
  logic [2:0]                      axi_arprot;
  logic [3:0]                      axi_arqos;
  logic                            axi_arvalid;
  logic                            axi_arready;
  logic [LMC_AXI_ID_WIDTH-1:0]     axi_rid;
  logic [LMC_AXI_DATA_WIDTH-1:0]   axi_rdata;
  logic [1:0]                      axi_rresp;
  logic                            axi_rlast;
  logic                            axi_rvalid;
  logic                            axi_rready;
  logic                            init_host_open;
  logic                            seq_host_hold;
  lmc_host_rd_t                    host_map_rd;
  logic                            host_map_rd_valid;
  logic                            map_host_rd_ready;
  lmc_host_wr_t                    host_map_wr;
  logic                            host_map_wr_valid;
  logic                            map_host_wr_ready;
  logic                            queue_host_wr_ack;
  lmc_rd_fwd_t                     queue_all_fwd;
  logic                            host_queue_fwd_ready;
  lmc_rd_cpl_t                     slot_all_cpl;
  lmc_rd_cpl_t                     slot_host_early_cpl;
  lmc_rd_cpl_t                     slot_host_early_ahead;
  logic                            host_pwr_wake;
  logic                            host_seq_idle;
  logic [1:0]                      host_regs_decerr;

  lmc_axi_host u_dut (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .cfg                        (cfg),
    .axi_awid                   (axi_awid),
    .axi_awaddr                 (axi_awaddr),
    .axi_awlen                  (axi_awlen),
    .axi_awsize                 (axi_awsize),
    .axi_awburst                (axi_awburst),
    .axi_awlock                 (axi_awlock),
    .axi_awcache                (axi_awcache),
    .axi_awprot                 (axi_awprot),
    .axi_awqos                  (axi_awqos),
    .axi_awvalid                (axi_awvalid),
    .axi_awready                (axi_awready),
    .axi_wdata                  (axi_wdata),
    .axi_wstrb                  (axi_wstrb),
    .axi_wlast                  (axi_wlast),
    .axi_wvalid                 (axi_wvalid),
    .axi_wready                 (axi_wready),
    .axi_bid                    (axi_bid),
    .axi_bresp                  (axi_bresp),
    .axi_bvalid                 (axi_bvalid),
    .axi_bready                 (axi_bready),
    .axi_arid                   (axi_arid),
    .axi_araddr                 (axi_araddr),
    .axi_arlen                  (axi_arlen),
    .axi_arsize                 (axi_arsize),
    .axi_arburst                (axi_arburst),
    .axi_arlock                 (axi_arlock),
    .axi_arcache                (axi_arcache),
    .axi_arprot                 (axi_arprot),
    .axi_arqos                  (axi_arqos),
    .axi_arvalid                (axi_arvalid),
    .axi_arready                (axi_arready),
    .axi_rid                    (axi_rid),
    .axi_rdata                  (axi_rdata),
    .axi_rresp                  (axi_rresp),
    .axi_rlast                  (axi_rlast),
    .axi_rvalid                 (axi_rvalid),
    .axi_rready                 (axi_rready),
    .init_host_open             (init_host_open),
    .seq_host_hold              (seq_host_hold),
    .host_map_rd                (host_map_rd),
    .host_map_rd_valid          (host_map_rd_valid),
    .map_host_rd_ready          (map_host_rd_ready),
    .host_map_wr                (host_map_wr),
    .host_map_wr_valid          (host_map_wr_valid),
    .map_host_wr_ready          (map_host_wr_ready),
    .queue_host_wr_ack          (queue_host_wr_ack),
    .queue_all_fwd              (queue_all_fwd),
    .host_queue_fwd_ready       (host_queue_fwd_ready),
    .slot_all_cpl               (slot_all_cpl),
    .slot_host_early_cpl        (slot_host_early_cpl),
    .slot_host_early_next_valid (slot_host_early_ahead.valid),
    .slot_host_early_next_tag   (slot_host_early_ahead.tag),
    .host_pwr_wake              (host_pwr_wake),
    .host_seq_idle              (host_seq_idle),
    .host_regs_decerr           (host_regs_decerr)
  );

  int unsigned cycle;
  int unsigned error_count;

  function automatic void fail(string reason);
    error_count++;
    $display("TEST FAILED: cycle %0d: %s", cycle, reason);
    $fatal(1, reason);
  endfunction

  function automatic int unsigned chance(int unsigned range);
    return $urandom_range(range - 1, 0);
  endfunction

  function automatic logic [LMC_LINE_BITS-1:0] random_line();
    logic [LMC_LINE_BITS-1:0] line;
    for (int word = 0; word < LMC_LINE_BITS / 32; word++) line[word*32 +: 32] = $urandom();
    return line;
  endfunction

  // One 64-byte access of a burst, as the AXI rules place its beats
  class access_item;
    logic [LMC_BLOCK_W-1:0]        block;
    int unsigned                   beats;
    bit                            decerr;
    bit                            burst_last;
    logic [LMC_AXI_STRB_WIDTH-1:0] strb;
    logic [LMC_LINE_BITS-1:0]      data;
    bit                            completed;
    logic [LMC_LINE_BITS-1:0]      return_data;
    lmc_resp_e                     return_resp;
    int unsigned                   burst_serial;
    logic [LMC_AXI_ID_WIDTH-1:0]   id;
    logic [3:0]                    qos;
    int unsigned                   address_cycle;
    int unsigned                   close_cycle;
  endclass

  // An AXI burst and the accesses it splits into
  class burst_item;
    bit                            write;
    int unsigned                   serial;
    logic [LMC_AXI_ID_WIDTH-1:0]   id;
    logic [LMC_AXI_ADDR_WIDTH-1:0] addr;
    logic [7:0]                    len;
    logic [2:0]                    size;
    logic [1:0]                    kind;
    logic [3:0]                    qos;
    longint unsigned               beat_addr[$];
    logic [LMC_AXI_DATA_WIDTH-1:0] wdata[$];
    logic [LMC_AXI_STRB_WIDTH-1:0] wstrb[$];
    access_item                    accesses[$];
    int unsigned                   beat_access[$];
    int unsigned                   sendable;
    int unsigned                   acked;
    bit                            any_decerr;

    // Beat addresses from the AXI address rules
    function void place_beats();
      longint unsigned bytes;
      longint unsigned aligned;
      longint unsigned container;
      longint unsigned wrap_base;
      longint unsigned beat;
      int unsigned     count;
      bytes     = longint'(1) << size;
      count     = int'(len) + 1;
      aligned   = (longint'(addr) / bytes) * bytes;
      container = bytes * count;
      wrap_base = (longint'(addr) / container) * container;
      beat_addr.delete();
      for (int unsigned index = 0; index < count; index++) begin
        case (kind)
          2'd0:    beat = addr;
          2'd2:    beat = wrap_base + ((longint'(addr) - wrap_base) + index * bytes) % container;
          default: beat = (index == 0) ? longint'(addr) : aligned + index * bytes;
        endcase
        beat_addr.push_back(beat);
      end
    endfunction

    // Byte lanes a beat may strobe
    function logic [LMC_AXI_STRB_WIDTH-1:0] lanes(int unsigned index);
      logic [LMC_AXI_STRB_WIDTH-1:0] mask;
      longint unsigned bytes;
      longint unsigned first;
      longint unsigned last;
      bytes = longint'(1) << size;
      first = beat_addr[index];
      last  = (beat_addr[index] / bytes) * bytes + bytes - 1;
      mask  = '0;
      for (longint unsigned byte_addr = first; byte_addr <= last; byte_addr++) begin
        mask[byte_addr % LINE_BYTES] = 1'b1;
      end
      return mask;
    endfunction

    // Group consecutive beats in one line into one access
    function void split(int unsigned capacity_log2);
      access_item item;
      accesses.delete();
      beat_access.delete();
      sendable   = 0;
      acked      = 0;
      any_decerr = 1'b0;
      for (int unsigned index = 0; index < beat_addr.size(); index++) begin
        if (index == 0 || (beat_addr[index] >> 6) != (beat_addr[index - 1] >> 6)) begin
          item              = new();
          item.block        = LMC_BLOCK_W'(beat_addr[index] >> 6);
          item.beats        = 0;
          item.strb         = '0;
          item.data         = '0;
          item.burst_serial = serial;
          item.id           = id;
          item.qos          = qos;
          item.decerr       = (capacity_log2 < LMC_BLOCK_W)
                              && ((longint'(item.block) >> capacity_log2) != 0);
          accesses.push_back(item);
        end
        item = accesses[accesses.size() - 1];
        item.beats++;
        beat_access.push_back(accesses.size() - 1);
        if (write) begin
          for (int lane = 0; lane < LMC_AXI_STRB_WIDTH; lane++) begin
            if (wstrb[index][lane]) begin
              item.strb[lane]        = 1'b1;
              item.data[lane*8 +: 8] = wdata[index][lane*8 +: 8];
            end
          end
        end
      end
      accesses[accesses.size() - 1].burst_last = 1'b1;
      foreach (accesses[index]) begin
        if (accesses[index].decerr) any_decerr = 1'b1;
        else sendable++;
      end
    endfunction
  endclass

  // Stimulus knobs
  int unsigned ar_rate;
  int unsigned aw_rate;
  int unsigned w_rate;
  int unsigned r_ready_rate;
  int unsigned b_ready_rate;
  int unsigned map_ready_rate;
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned fwd_rate;
  int unsigned error_rate;
  int unsigned foreign_rate;
  int unsigned id_count;
  int unsigned narrow_rate;
  int unsigned long_rate;
  int unsigned high_addr_rate;
  int unsigned capacity_log2;
  bit          full_width_only;
  bit          single_access;
  int unsigned addr_bits;
  bit          hold_completions;
  int unsigned w_lead;

  // Traffic state
  int unsigned     serial_next;
  int unsigned     reads_wanted;
  int unsigned     writes_wanted;
  burst_item       ar_pending[$];
  burst_item       aw_pending[$];
  burst_item       w_pending[$];
  int unsigned     w_beat;
  access_item      map_read_expect[$];
  access_item      map_write_expect[$];
  burst_item       b_expect[$];
  burst_item       ack_owner[$];
  int unsigned     ack_due[$];
  access_item      r_expect_access[256][$];
  int unsigned     r_expect_beat[256];
  access_item      tag_access[TAGS];
  bit              tag_busy[TAGS];
  int unsigned     tag_due[TAGS];
  bit              tag_by_fwd[TAGS];
  int unsigned     outstanding;
  int unsigned     outstanding_max;
  bit              fwd_busy;
  int unsigned     decerr_expected;
  int unsigned     decerr_seen;

  // Statistics
  int unsigned count_ar;
  int unsigned count_aw;
  int unsigned count_r_beats;
  int unsigned count_b;
  int unsigned count_map_rd;
  int unsigned count_map_wr;
  int unsigned count_cpl;
  int unsigned count_fwd;
  int unsigned count_slverr;
  int unsigned count_decerr_beats;
  int unsigned count_w_early;
  int unsigned bypass_checks;
  int unsigned r_wait;
  int unsigned b_wait;
  int unsigned waited_max;
  int unsigned count_waited_saturated[string];

  // Build a random burst that keeps to the AXI rules
  function automatic burst_item new_burst(bit write);
    burst_item burst;
    longint unsigned bytes;
    longint unsigned span;
    burst        = new();
    burst.write  = write;
    burst.serial = serial_next++;
    burst.id     = LMC_AXI_ID_WIDTH'($urandom_range(id_count - 1, 0));
    burst.qos    = 4'($urandom());
    burst.size   = (chance(100) < narrow_rate && !full_width_only) ? 3'($urandom_range(5, 0)) : 3'd6;
    case (chance(10))
      0, 1:    burst.kind = 2'd0;
      2, 3:    burst.kind = 2'd2;
      default: burst.kind = 2'd1;
    endcase
    if (full_width_only) burst.kind = 2'd1;
    case (burst.kind)
      2'd0:    burst.len = 8'($urandom_range(15, 0));
      2'd2:    burst.len = 8'((2 << $urandom_range(3, 0)) - 1);
      default: burst.len = (chance(100) < long_rate) ? 8'($urandom_range(255, 0))
                                                     : 8'($urandom_range(7, 0));
    endcase
    if (full_width_only) burst.len = 8'd255;
    if (single_access) begin
      burst.kind = 2'd1;
      burst.size = 3'd6;
      burst.len  = 8'd0;
    end
    bytes = longint'(1) << burst.size;
    burst.addr = LMC_AXI_ADDR_WIDTH'({$urandom(), $urandom()});
    if (chance(100) >= high_addr_rate) begin
      for (int unsigned bit_index = addr_bits; bit_index < LMC_AXI_ADDR_WIDTH; bit_index++) begin
        burst.addr[bit_index] = 1'b0;
      end
    end
    if (burst.kind == 2'd2 || full_width_only || chance(2) == 0) begin
      burst.addr = LMC_AXI_ADDR_WIDTH'((longint'(burst.addr) / bytes) * bytes);
    end

    // Keep an incrementing burst inside its 4 KB page
    if (burst.kind == 2'd1) begin
      span = (longint'(burst.addr) % 4096) / bytes * bytes + (longint'(burst.len) + 1) * bytes;
      if (span > 4096) burst.addr[11:0] = '0;
      span = (longint'(burst.len) + 1) * bytes;
      if (span > 4096) burst.len = 8'(4096 / bytes - 1);
    end
    burst.place_beats();
    if (write) begin
      for (int unsigned index = 0; index < burst.beat_addr.size(); index++) begin
        logic [LMC_AXI_STRB_WIDTH-1:0] allowed;
        logic [LMC_AXI_STRB_WIDTH-1:0] strobes;
        allowed = burst.lanes(index);
        case (chance(20))
          0:       strobes = '0;
          1, 2, 3: strobes = allowed & {$urandom(), $urandom()};
          default: strobes = allowed;
        endcase
        burst.wdata.push_back(random_line());
        burst.wstrb.push_back(strobes);
      end
    end
    burst.split(capacity_log2);
    return burst;
  endfunction

  // Wait an access must carry, counted from the later of its address and closing data handshakes
  function automatic void check_waited(string what, access_item item, logic [LMC_WAIT_W-1:0] got);
    int unsigned start;
    int unsigned want;
    start = (item.close_cycle > item.address_cycle) ? item.close_cycle : item.address_cycle;
    want  = cycle - start;
    if (want >= (1 << LMC_WAIT_W)) begin
      want = (1 << LMC_WAIT_W) - 1;
      count_waited_saturated[what]++;
    end
    if (int'(got) != want) fail($sformatf("%s access waited %0d, expected %0d", what, got, want));
    if (want > waited_max) waited_max = want;
  endfunction

  // Expect the accesses and R beats of an accepted read
  function automatic void accept_read(burst_item burst);
    count_ar++;
    foreach (burst.accesses[index]) begin
      access_item item;
      item = burst.accesses[index];
      item.address_cycle = cycle;
      if (item.decerr) decerr_expected++;
      else map_read_expect.push_back(item);
      r_expect_access[burst.id].push_back(item);
    end
  endfunction

  function automatic void accept_write(burst_item burst);
    count_aw++;
    foreach (burst.accesses[index]) begin
      burst.accesses[index].address_cycle = cycle;
      if (burst.accesses[index].decerr) decerr_expected++;
      else map_write_expect.push_back(burst.accesses[index]);
    end
    b_expect.push_back(burst);
  endfunction

  // Bursts on the write data side, looked up by serial number
  burst_item write_by_serial[int unsigned];

  // Pending completions driven on the slot and forward buses
  lmc_rd_cpl_t cpl_next;
  lmc_rd_fwd_t fwd_next;

  function automatic void complete(int unsigned tag, logic [LMC_LINE_BITS-1:0] data,
                                   lmc_resp_e resp);
    access_item item;
    item = tag_access[tag];
    if (!tag_busy[tag]) fail($sformatf("completion for idle tag %0d", tag));
    item.completed   = 1'b1;
    item.return_data = data;
    item.return_resp = resp;
    tag_busy[tag]    = 1'b0;
    outstanding--;
  endfunction

  // Check one R beat against the oldest access of its ID
  function automatic void check_r_beat();
    access_item item;
    int unsigned id;
    id = int'(axi_rid);
    if (r_expect_access[id].size() == 0) fail($sformatf("R beat for ID %0d with nothing expected", id));
    item = r_expect_access[id][0];
    if (item.decerr) begin
      if (axi_rresp != LMC_RESP_DECERR) fail($sformatf("ID %0d: RRESP %0d, expected DECERR", id, axi_rresp));
      if (axi_rdata != '0) fail("DECERR beat carries data");
      count_decerr_beats++;
    end else begin
      if (!item.completed) fail($sformatf("ID %0d: R beat before its line returned", id));
      if (axi_rresp != item.return_resp) begin
        fail($sformatf("ID %0d: RRESP %0d, expected %0d", id, axi_rresp, item.return_resp));
      end
      if (axi_rdata != item.return_data) fail($sformatf("ID %0d: R data mismatch", id));
      if (axi_rresp == LMC_RESP_SLVERR) count_slverr++;
    end
    r_expect_beat[id]++;
    if (axi_rlast != (item.burst_last && r_expect_beat[id] == item.beats)) begin
      fail($sformatf("ID %0d: RLAST %0d on beat %0d of %0d", id, axi_rlast, r_expect_beat[id],
                     item.beats));
    end
    if (r_expect_beat[id] == item.beats) begin
      r_expect_beat[id] = 0;
      void'(r_expect_access[id].pop_front());
    end
    count_r_beats++;
  endfunction

  function automatic void reset_model();
    ar_pending.delete();
    aw_pending.delete();
    w_pending.delete();
    write_by_serial.delete();
    w_beat = 0;
    map_read_expect.delete();
    map_write_expect.delete();
    b_expect.delete();
    ack_owner.delete();
    ack_due.delete();
    foreach (r_expect_beat[id]) begin
      r_expect_access[id].delete();
      r_expect_beat[id] = 0;
    end
    foreach (tag_busy[tag]) tag_busy[tag] = 1'b0;
    outstanding     = 0;
    fwd_busy        = 1'b0;
    decerr_expected = 0;
    decerr_seen     = 0;
    reads_wanted    = 0;
    writes_wanted   = 0;
  endfunction

  // Latency probes for the idle paths
  int unsigned ar_fire_cycle;
  int unsigned cpl_cycle;
  bit          probe_latency;
  int unsigned map_latency_max;
  int unsigned r_latency_max;

  // Sample the edge, check, then drive the next cycle
  always @(posedge clk) begin
    bit ar_fire;
    bit aw_fire;
    bit w_fire;
    cycle++;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog: test did not finish");

    if (host_pwr_wake != (axi_arvalid || axi_awvalid)) fail("host_pwr_wake does not follow ARVALID or AWVALID");

    if (!rst_n) begin
      if (axi_rvalid || axi_bvalid || host_map_rd_valid || host_map_wr_valid) begin
        fail("valid output during reset");
      end
    end else begin
      ar_fire = axi_arvalid && axi_arready;
      aw_fire = axi_awvalid && axi_awready;
      w_fire  = axi_wvalid && axi_wready;
      if (!init_host_open && (ar_fire || aw_fire || w_fire)) fail("transfer taken before the port opened");

      // Idle claims no accepted access is waiting
      if (host_seq_idle && (map_read_expect.size() != 0 || map_write_expect.size() != 0)) begin
        fail("host_seq_idle while an accepted access waits");
      end

      // Address channels
      if (ar_fire) begin
        accept_read(ar_pending[0]);
        void'(ar_pending.pop_front());
        ar_fire_cycle = cycle;
      end
      if (aw_fire) begin
        accept_write(aw_pending[0]);
        void'(aw_pending.pop_front());
      end

      // Write data beats, perhaps ahead of their AW
      if (w_fire) begin
        if (w_beat == 0 && aw_pending.size() > 0 && aw_pending[0].serial == w_pending[0].serial) begin
          count_w_early++;
        end
        w_pending[0].accesses[w_pending[0].beat_access[w_beat]].close_cycle = cycle;
        w_beat++;
        if (w_beat == w_pending[0].beat_addr.size()) begin
          w_beat = 0;
          void'(w_pending.pop_front());
        end
      end

      // Read accesses into the request pipeline
      if (host_map_rd_valid && map_host_rd_ready) begin
        access_item  item;
        int unsigned tag;
        if (map_read_expect.size() == 0) fail("unexpected read access");
        item = map_read_expect.pop_front();
        tag  = int'(host_map_rd.tag);
        if (host_map_rd.block != item.block) begin
          fail($sformatf("read block %h, expected %h", host_map_rd.block, item.block));
        end
        if (host_map_rd.id != item.id) fail("read access carries the wrong ID");
        if (host_map_rd.qos_high != (item.qos >= cfg.sched.qos_threshold)) fail("read QoS class");
        check_waited("read", item, host_map_rd.waited);
        if (tag_busy[tag]) fail($sformatf("tag %0d handed out twice", tag));
        if (probe_latency && cycle - ar_fire_cycle > map_latency_max) begin
          map_latency_max = cycle - ar_fire_cycle;
        end
        tag_busy[tag]   = 1'b1;
        tag_access[tag] = item;
        tag_by_fwd[tag] = chance(100) < fwd_rate;
        tag_due[tag]    = cycle + $urandom_range(latency_max, latency_min);
        outstanding++;
        if (outstanding > outstanding_max) outstanding_max = outstanding;
        if (outstanding > TAGS) fail("more reads outstanding than tags");
        count_map_rd++;
      end

      // Write accesses into the request pipeline, acked later in order
      if (host_map_wr_valid && map_host_wr_ready) begin
        access_item item;
        if (map_write_expect.size() == 0) fail("unexpected write access");
        item = map_write_expect.pop_front();
        if (host_map_wr.block != item.block) begin
          fail($sformatf("write block %h, expected %h", host_map_wr.block, item.block));
        end
        if (host_map_wr.strb != item.strb) fail("write strobes differ");
        if (host_map_wr.qos_high != (item.qos >= cfg.sched.qos_threshold)) fail("write QoS class");
        check_waited("write", item, host_map_wr.waited);
        for (int lane = 0; lane < LMC_AXI_STRB_WIDTH; lane++) begin
          if (item.strb[lane] && host_map_wr.data[lane*8 +: 8] != item.data[lane*8 +: 8]) begin
            fail($sformatf("write data differs in byte %0d", lane));
          end
        end
        ack_owner.push_back(b_expect[0]);
        foreach (b_expect[index]) begin
          if (b_expect[index].serial == item.burst_serial) begin
            ack_owner[ack_owner.size() - 1] = b_expect[index];
            break;
          end
        end
        ack_due.push_back(cycle + $urandom_range(6, 1));
        count_map_wr++;
      end
      if (queue_host_wr_ack) begin
        burst_item owner;
        owner = ack_owner.pop_front();
        owner.acked++;
      end

      // Completions seen on the buses this cycle, a line counting from its early copy
      if (slot_host_early_cpl.valid && slot_host_early_cpl.tag.kind == LMC_RET_HOST) begin
        complete(int'(slot_host_early_cpl.tag.index), slot_host_early_cpl.data,
                 (|slot_host_early_cpl.uncorrectable || slot_host_early_cpl.phy_error) ? LMC_RESP_SLVERR
                                                                                        : LMC_RESP_OKAY);
        cpl_cycle = cycle;
        count_cpl++;
      end
      if (queue_all_fwd.valid && queue_all_fwd.tag.kind == LMC_RET_HOST && host_queue_fwd_ready) begin
        complete(int'(queue_all_fwd.tag.index), queue_all_fwd.data, queue_all_fwd.resp);
        fwd_busy = 1'b0;
        count_fwd++;
      end

      // Return channels
      if (axi_rvalid && probe_latency && r_wait == 0 && cycle - cpl_cycle == 1) bypass_checks++;
      if (axi_rvalid && probe_latency && cycle - cpl_cycle > r_latency_max && r_wait == 0) begin
        r_latency_max = cycle - cpl_cycle;
      end
      if (axi_rvalid && axi_rready) check_r_beat();
      r_wait = (axi_rvalid && !axi_rready) ? r_wait + 1 : 0;
      if (axi_bvalid) begin
        burst_item burst;
        if (b_expect.size() == 0) fail("B with no write outstanding");
        burst = b_expect[0];
        if (axi_bid != burst.id) fail($sformatf("BID %0d, expected %0d", axi_bid, burst.id));
        if (axi_bresp != (burst.any_decerr ? LMC_RESP_DECERR : LMC_RESP_OKAY)) begin
          fail($sformatf("BRESP %0d for burst %0d", axi_bresp, burst.serial));
        end
        if (burst.acked != burst.sendable) begin
          fail($sformatf("B before every access was acked (%0d of %0d)", burst.acked, burst.sendable));
        end
        if (axi_bready) begin
          void'(b_expect.pop_front());
          count_b++;
        end
      end
      b_wait = (axi_bvalid && !axi_bready) ? b_wait + 1 : 0;
      decerr_seen += host_regs_decerr;

      if (r_wait > STALL_LIMIT || b_wait > STALL_LIMIT) fail("response stalled");
    end

    // Master: new bursts
    if (rst_n && ar_pending.size() == 0 && reads_wanted > 0) begin
      ar_pending.push_back(new_burst(1'b0));
      reads_wanted--;
    end
    if (rst_n && aw_pending.size() == 0 && writes_wanted > 0) begin
      burst_item burst;
      burst = new_burst(1'b1);
      aw_pending.push_back(burst);
      w_pending.push_back(burst);
      writes_wanted--;
    end

    // Master: address and data channels
    if (ar_pending.size() > 0 && (axi_arvalid && !axi_arready || chance(100) < ar_rate)) begin
      axi_arvalid <= 1'b1;
      axi_arid    <= ar_pending[0].id;
      axi_araddr  <= ar_pending[0].addr;
      axi_arlen   <= ar_pending[0].len;
      axi_arsize  <= ar_pending[0].size;
      axi_arburst <= ar_pending[0].kind;
      axi_arqos   <= ar_pending[0].qos;
      axi_arlock  <= 1'($urandom());
    end else begin
      axi_arvalid <= 1'b0;
    end
    if (aw_pending.size() > 0 && (axi_awvalid && !axi_awready || chance(100) < aw_rate)
        && (w_lead == 0 || w_pending.size() < aw_pending.size()
            || aw_pending[0].serial != w_pending[0].serial || w_beat > 0)) begin
      axi_awvalid <= 1'b1;
      axi_awid    <= aw_pending[0].id;
      axi_awaddr  <= aw_pending[0].addr;
      axi_awlen   <= aw_pending[0].len;
      axi_awsize  <= aw_pending[0].size;
      axi_awburst <= aw_pending[0].kind;
      axi_awqos   <= aw_pending[0].qos;
      axi_awlock  <= 1'($urandom());
    end else begin
      axi_awvalid <= 1'b0;
    end
    if (w_pending.size() > 0 && (axi_wvalid && !axi_wready || chance(100) < w_rate)) begin
      axi_wvalid <= 1'b1;
      axi_wdata  <= w_pending[0].wdata[w_beat];
      axi_wstrb  <= w_pending[0].wstrb[w_beat];
      axi_wlast  <= (w_beat + 1 == w_pending[0].beat_addr.size());
    end else begin
      axi_wvalid <= 1'b0;
    end
    axi_rready <= chance(100) < r_ready_rate;
    axi_bready <= chance(100) < b_ready_rate;

    // Request pipeline side
    map_host_rd_ready <= chance(100) < map_ready_rate;
    map_host_wr_ready <= chance(100) < map_ready_rate;
    queue_host_wr_ack <= 1'b0;
    if (ack_due.size() > 0 && cycle >= ack_due[0]) begin
      queue_host_wr_ack <= 1'b1;
      void'(ack_due.pop_front());
    end

    // Completions: the slot engine never waits, names each early line's tag a cycle ahead, and repeats
    // the line on its bus a cycle later. Forwards hold until taken
    cpl_next = '0;
    begin
      int unsigned start;
      start = $urandom_range(TAGS - 1, 0);
      for (int unsigned offset = 0; offset < TAGS; offset++) begin
        int unsigned tag;
        tag = (start + offset) % TAGS;
        if (rst_n && tag_busy[tag] && !tag_by_fwd[tag] && cycle >= tag_due[tag] && !hold_completions) begin
          cpl_next.valid     = 1'b1;
          cpl_next.tag.kind  = LMC_RET_HOST;
          cpl_next.tag.index = LMC_TAG_IDX_W'(tag);
          cpl_next.data      = random_line();
          cpl_next.corrected = LMC_WORDS'($urandom());
          if (chance(100) < error_rate) cpl_next.uncorrectable = LMC_WORDS'(1 << $urandom_range(7, 0));
          if (chance(100) < error_rate) cpl_next.phy_error = 1'b1;
          tag_due[tag] = ~0;
          break;
        end
      end
      if (!cpl_next.valid && chance(100) < foreign_rate) begin
        cpl_next.valid     = 1'b1;
        cpl_next.tag.kind  = lmc_ret_kind_e'($urandom_range(3, 1));
        cpl_next.tag.index = LMC_TAG_IDX_W'($urandom());
        cpl_next.data      = random_line();
      end
    end
    slot_host_early_ahead <= cpl_next;
    slot_host_early_cpl   <= slot_host_early_ahead;
    slot_all_cpl          <= slot_host_early_cpl;

    if (!(queue_all_fwd.valid && queue_all_fwd.tag.kind == LMC_RET_HOST && !host_queue_fwd_ready)) begin
      fwd_next = '0;
      if (rst_n && !hold_completions) begin
        for (int unsigned tag = 0; tag < TAGS; tag++) begin
          if (tag_busy[tag] && tag_by_fwd[tag] && cycle >= tag_due[tag]) begin
            fwd_next.valid     = 1'b1;
            fwd_next.tag.kind  = LMC_RET_HOST;
            fwd_next.tag.index = LMC_TAG_IDX_W'(tag);
            fwd_next.data      = random_line();
            fwd_next.resp      = (chance(100) < error_rate) ? LMC_RESP_SLVERR : LMC_RESP_OKAY;
            tag_due[tag]       = ~0;
            break;
          end
        end
      end
      if (!fwd_next.valid && chance(100) < foreign_rate) begin
        fwd_next.valid     = 1'b1;
        fwd_next.tag.kind  = lmc_ret_kind_e'($urandom_range(3, 1));
        fwd_next.tag.index = LMC_TAG_IDX_W'($urandom());
        fwd_next.data      = random_line();
      end
      queue_all_fwd <= fwd_next;
    end

    if (!rst_n) begin
      axi_arvalid   <= 1'b0;
      axi_awvalid   <= 1'b0;
      axi_wvalid    <= 1'b0;
      slot_all_cpl          <= '0;
      slot_host_early_cpl   <= '0;
      slot_host_early_ahead <= '0;
      queue_all_fwd       <= '0;
    end
  end

  task automatic run_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Traffic profile
  task automatic set_master(int unsigned ar, int unsigned aw, int unsigned w, int unsigned r_ready,
                            int unsigned b_ready);
    ar_rate      = ar;
    aw_rate      = aw;
    w_rate       = w;
    r_ready_rate = r_ready;
    b_ready_rate = b_ready;
  endtask

  task automatic set_slave(int unsigned map_ready, int unsigned low, int unsigned high,
                           int unsigned fwd, int unsigned errors);
    map_ready_rate = map_ready;
    latency_min    = low;
    latency_max    = high;
    fwd_rate       = fwd;
    error_rate     = errors;
  endtask

  // Run bursts and wait until every response is back
  task automatic run_traffic(string name, int unsigned reads, int unsigned writes);
    int unsigned waited;
    int unsigned start_cycle;
    int unsigned r_start;
    int unsigned b_start;
    r_start       = count_r_beats;
    b_start       = count_b;
    start_cycle   = cycle;
    reads_wanted  = reads;
    writes_wanted = writes;
    waited        = 0;
    while (reads_wanted > 0 || writes_wanted > 0 || ar_pending.size() > 0 || aw_pending.size() > 0
           || w_pending.size() > 0 || map_read_expect.size() > 0 || map_write_expect.size() > 0
           || b_expect.size() > 0 || outstanding > 0 || !all_r_done()) begin
      @(posedge clk);
      waited++;
      if (waited > STALL_LIMIT * 20) fail($sformatf("%s: traffic did not drain", name));
    end
    run_cycles(10);
    if (decerr_seen != decerr_expected) begin
      fail($sformatf("%s: %0d DECERR pulses for %0d out-of-range accesses", name, decerr_seen,
                     decerr_expected));
    end
    if (name != "") $display("  %s: %0d cycles, R beats %0d, B %0d, outstanding peak %0d", name, cycle - start_cycle,
             count_r_beats - r_start, count_b - b_start, outstanding_max);
  endtask

  function automatic bit all_r_done();
    foreach (r_expect_beat[id]) if (r_expect_access[id].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic apply_reset(int unsigned cycles, bit reopen);
    @(negedge clk);
    rst_n          = 1'b0;
    init_host_open = 1'b0;
    reset_model();
    repeat (cycles) @(negedge clk);
    rst_n          = 1'b1;
    init_host_open = reopen;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_axi_host: seed %0d", seed);
    cfg = '0;
    cfg.map.capacity_log2     = 6'd20;
    cfg.sched.qos_threshold   = 4'd8;
    capacity_log2             = 20;
    id_count                  = 16;
    narrow_rate               = 30;
    long_rate                 = 20;
    high_addr_rate            = 5;
    addr_bits                 = 26;
    foreign_rate              = 10;
    seq_host_hold             = 1'b0;
    axi_awcache               = '0;
    axi_awprot                = '0;
    axi_arcache               = '0;
    axi_arprot                = '0;
    set_master(60, 60, 70, 70, 70);
    set_slave(70, 3, 40, 30, 5);
    reset_model();
    init_host_open = 1'b0;

    // Give reset an edge of its own before the first clock edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Requests wait while the port is closed
    $display("phase 1: closed port, then open with requests waiting");
    reads_wanted  = 4;
    writes_wanted = 4;
    run_cycles(40);
    if (count_ar != 0 || count_aw != 0) fail("burst accepted while closed");
    @(negedge clk);
    init_host_open = 1'b1;
    run_traffic("open", 0, 0);

    // Idle paths: AR to the request pipeline, completion straight to RVALID
    $display("phase 2: idle latency and the return bypass");
    set_master(100, 0, 0, 100, 100);
    set_slave(100, 20, 20, 0, 0);
    foreign_rate    = 0;
    high_addr_rate  = 0;
    single_access   = 1'b1;
    probe_latency   = 1'b1;
    for (int index = 0; index < 40; index++) begin
      run_traffic("", 1, 0);
    end
    probe_latency  = 1'b0;
    single_access  = 1'b0;
    high_addr_rate = 5;
    $display("  AR to access valid %0d cycles, completion to RVALID %0d cycles, bypass hits %0d",
             map_latency_max, r_latency_max, bypass_checks);
    if (map_latency_max != 1) fail("first access did not leave the cycle after the AR handshake");
    if (r_latency_max != 1 || bypass_checks != 40) fail("idle completion did not reach RVALID in one cycle");

    // Mixed random traffic with backpressure and errors
    $display("phase 3: random bursts, narrow and unaligned, backpressure, errors");
    foreign_rate = 10;
    set_master(60, 60, 70, 60, 60);
    set_slave(70, 2, 60, 30, 5);
    run_traffic("mixed", 1500, 1500);

    // Out-of-range beats with a capacity of 512 bytes, so bursts straddle the limit and wrap across it
    $display("phase 4: DECERR beyond the configured capacity");
    @(negedge clk);
    capacity_log2         = 3;
    cfg.map.capacity_log2 = 6'd3;
    high_addr_rate        = 0;
    addr_bits             = 11;
    narrow_rate           = 50;
    run_traffic("decerr", 600, 600);
    @(negedge clk);
    capacity_log2         = 20;
    cfg.map.capacity_log2 = 6'd20;
    high_addr_rate        = 5;
    addr_bits             = 26;

    // Many IDs with scattered latency, then a single ID
    $display("phase 5: per-ID order, 256 IDs and 1 ID");
    id_count = 256;
    set_slave(80, 1, 150, 40, 2);
    run_traffic("256 IDs", 1500, 300);
    id_count = 1;
    run_traffic("1 ID", 600, 300);
    id_count = 4;

    // Full tag pool
    $display("phase 6: every read tag outstanding");
    set_master(100, 0, 0, 100, 100);
    set_slave(100, 1, 20, 30, 0);
    hold_completions = 1'b1;
    high_addr_rate   = 0;
    reads_wanted     = 200;
    outstanding_max  = 0;
    run_cycles(600);
    if (outstanding != TAGS) fail($sformatf("tag pool not filled (%0d outstanding)", outstanding));
    hold_completions = 1'b0;
    high_addr_rate   = 5;
    run_traffic("tag pool", 0, 0);

    // W beats ahead of their AW
    $display("phase 7: write data before the address");
    set_master(0, 5, 100, 80, 80);
    set_slave(80, 1, 20, 30, 0);
    w_lead = 1;
    run_traffic("W first", 0, 300);
    w_lead = 0;
    $display("  write bursts whose first beat came before the AW %0d", count_w_early);
    if (count_w_early == 0) fail("no W beat arrived ahead of its AW");

    // Throughput of full-width bursts
    $display("phase 8: full-width throughput");
    begin
      int unsigned start_cycle;
      int unsigned start_rd;
      int unsigned start_wr;
      int unsigned start_beats;
      full_width_only = 1'b1;
      foreign_rate    = 0;
      high_addr_rate  = 0;
      set_master(100, 100, 100, 100, 100);
      set_slave(100, 10, 10, 0, 0);
      start_cycle = cycle;
      start_rd    = count_map_rd;
      start_beats = count_r_beats;
      run_traffic("read stream", 64, 0);
      $display("  read accesses per cycle %0.3f, R beats per cycle %0.3f",
               real'(count_map_rd - start_rd) / real'(cycle - start_cycle),
               real'(count_r_beats - start_beats) / real'(cycle - start_cycle));
      if (real'(count_map_rd - start_rd) / real'(cycle - start_cycle) < 0.9) fail("read throughput below 0.9");
      start_cycle = cycle;
      start_wr    = count_map_wr;
      run_traffic("write stream", 0, 64);
      $display("  write accesses per cycle %0.3f",
               real'(count_map_wr - start_wr) / real'(cycle - start_cycle));
      if (real'(count_map_wr - start_wr) / real'(cycle - start_cycle) < 0.9) fail("write throughput below 0.9");
      full_width_only = 1'b0;
      foreign_rate    = 10;
      high_addr_rate  = 5;
    end

    // Hold: bursts in progress finish, then the port reports idle
    $display("phase 9: sequencer hold");
    set_master(60, 60, 80, 70, 70);
    set_slave(60, 2, 40, 30, 2);
    reads_wanted  = 400;
    writes_wanted = 400;
    run_cycles(300);
    @(negedge clk);
    seq_host_hold = 1'b1;
    begin
      int unsigned waited;
      waited = 0;
      while (!host_seq_idle) begin
        @(posedge clk);
        waited++;
        if (waited > 5000) fail("host_seq_idle never rose under hold");
      end
      $display("  idle %0d cycles after hold", waited);
      run_cycles(50);
      if (!host_seq_idle) fail("a burst was accepted under hold");
    end
    @(negedge clk);
    seq_host_hold = 1'b0;
    run_traffic("after hold", 0, 0);

    // Accesses held past the top of the wait count
    $display("phase 10: accesses held until their wait count saturates");
    set_master(100, 100, 100, 100, 100);
    set_slave(0, 1, 20, 30, 0);
    reads_wanted  = 6;
    writes_wanted = 6;
    run_cycles((1 << LMC_WAIT_W) + 200);
    set_slave(100, 1, 20, 30, 0);
    run_traffic("held", 0, 0);
    $display("  read and write accesses with a saturated wait %0d and %0d, longest wait %0d",
             count_waited_saturated["read"], count_waited_saturated["write"], waited_max);
    if (count_waited_saturated["read"] == 0 || count_waited_saturated["write"] == 0) begin
      fail("a read or write access did not reach the saturated wait");
    end

    // Reset under traffic, then bursts in the first cycle after reset
    $display("phase 11: reset under traffic");
    set_master(80, 80, 80, 60, 60);
    reads_wanted  = 300;
    writes_wanted = 300;
    run_cycles(400);
    apply_reset(3, 1'b1);
    set_master(100, 100, 100, 80, 80);
    run_traffic("after reset", 200, 200);
    reads_wanted  = 100;
    writes_wanted = 100;
    run_cycles(150);
    apply_reset(1, 1'b1);
    run_traffic("after short reset", 100, 100);

    // Every out-of-range access pulsed the counter once
    run_cycles(80);
    $display("summary: AR %0d AW %0d R beats %0d B %0d, accesses %0d/%0d, completions %0d/%0d, SLVERR beats %0d, DECERR beats %0d",
             count_ar, count_aw, count_r_beats, count_b, count_map_rd, count_map_wr, count_cpl,
             count_fwd, count_slverr, count_decerr_beats);
    $display("  DECERR accesses expected %0d, pulses %0d (since the last reset)", decerr_expected,
             decerr_seen);
    if (decerr_expected != decerr_seen) fail("DECERR pulse count differs");
    if (count_slverr == 0 || count_decerr_beats == 0) fail("error responses not exercised");
    if (error_count == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
