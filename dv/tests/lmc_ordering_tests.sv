// Loimaa-MC ordering tests

package lmc_ordering_tests_pkg;
  import lmc_pkg::*;
  import lmc_tb_pkg::*;
  import lmc_test_base_pkg::*;

  // Strobes with every word full, empty or partly set
  function automatic logic [LMC_AXI_STRB_WIDTH-1:0] mixed_strobes(input int unsigned partial_words = 2);
    logic [LMC_AXI_STRB_WIDTH-1:0] strb;
    for (int word = 0; word < LMC_WORDS; word++) begin
      case ($urandom % 3)
        0: strb[word*8 +: 8] = 8'hFF;
        1: strb[word*8 +: 8] = 8'h00;
        default: strb[word*8 +: 8] = 8'($urandom) | 8'h01;
      endcase
    end
    for (int count = 0; count < int'(partial_words); count++) begin
      int word;
      word = $urandom % LMC_WORDS;
      strb[word*8 +: 8] = 8'h3C;
    end
    return strb;
  endfunction

  // Read issued in the cycle after the B of a write to its line
  class test_read_after_b extends lmc_test;
    virtual task run();
      lmc_axi_txn write_txn;
      lmc_axi_txn read_txn;
      longint     line_index;
      env.boot();
      env.axi.gap_percent     = 0;
      env.axi.max_delay       = 0;
      env.axi.w_first_percent = 0;
      env.axi.bready_percent  = 100;
      fill_lines(0, 32);
      for (int round = 0; round < 240; round++) begin
        line_index = $urandom % 32;
        case (round % 4)
          0: write_txn = env.line_write(line_index, random_line(), '1, $urandom % 4);
          1: write_txn = env.line_write(line_index, random_line(), mixed_strobes(), $urandom % 4);
          2: write_txn = env.line_write(line_index, random_line(), {{56{1'b0}}, 8'hFF}, $urandom % 4);
          default: begin
            env.traffic.base_line      = line_index;
            env.traffic.window_lines   = 1;
            env.traffic.narrow_percent = 100;
            env.traffic.beyond_percent = 0;
            write_txn = env.traffic.make(1'b1);
            env.axi.send(write_txn);
          end
        endcase
        env.wait_done(write_txn);
        read_txn = env.line_read(line_index, 4 + ($urandom % 4));
        if ((round % 3) == 0) begin
          env.wait_done(read_txn);
        end
        if ((round % 60) == 59) begin
          note($sformatf("read after B: %0d rounds", round + 1));
        end
      end
      env.finish();
    endtask
  endclass

  // Reads and writes to one line in flight together
  class test_overlap extends lmc_test;
    virtual task run();
      env.boot();
      fill_lines(0, 8);
      for (int round = 0; round < 300; round++) begin
        longint line_index;
        line_index = $urandom % 8;
        while (env.axi.reads_open + env.axi.writes_open >= 24) begin
          env.board.core_cycles(1);
        end
        if (chance(50)) begin
          void'(env.line_write(line_index, random_line(), chance(70) ? '1 : mixed_strobes(), $urandom % 8));
          void'(env.line_read(line_index, 8 + ($urandom % 8)));
        end else begin
          void'(env.line_read(line_index, 8 + ($urandom % 8)));
          void'(env.line_write(line_index, random_line(), chance(70) ? '1 : mixed_strobes(), $urandom % 8));
        end
        env.board.core_cycles($urandom % 6);
        if ((round % 100) == 99) begin
          note($sformatf("overlap: %0d rounds", round + 1));
        end
      end
      env.finish();
    endtask
  endclass

  // Partial writes to one line back to back, merged in AW order
  class test_merge_partial extends lmc_test;
    virtual task run();
      env.boot();
      env.axi.gap_percent = 0;
      env.axi.max_delay   = 0;
      for (int round = 0; round < 80; round++) begin
        longint line_index;
        int     writes;
        line_index = 64 + round;
        void'(env.line_write(line_index, random_line(), '1, 0));
        writes = 3 + ($urandom % 6);
        for (int index = 0; index < writes; index++) begin
          logic [LMC_AXI_STRB_WIDTH-1:0] strb;
          strb = chance(50) ? mixed_strobes(1) : ({{60{1'b0}}, 4'hF} << (4 * ($urandom % 4)));
          void'(env.line_write(line_index, random_line(), strb, $urandom % 4));
          if (chance(20)) begin
            void'(env.line_read(line_index, 5));
          end
        end
        env.wait_idle();
        void'(env.line_read(line_index, 6));
        if ((round % 20) == 19) begin
          note($sformatf("merge: %0d rounds", round + 1));
        end
      end
      env.finish();
    endtask
  endclass

  // Reads forwarded from entries that lack bytes
  class test_forward_unstrobed extends lmc_test;
    virtual task run();
      lmc_axi_txn  partial;
      lmc_axi_txn  after_b;
      int unsigned forwarded;
      forwarded = 0;
      env.boot();
      env.axi.gap_percent = 0;
      env.axi.max_delay   = 0;
      for (int round = 0; round < 80; round++) begin
        longint line_index;
        line_index = 200 + round;
        void'(env.line_write(line_index, random_line(), '1, 0));
        if (round % 2) begin
          env.wait_queues_empty();
        end
        partial = env.line_write(line_index, random_line(), mixed_strobes(1 + (round % 3)), 1);
        if (chance(50)) begin
          void'(env.line_read(line_index, 2));
        end
        env.wait_done(partial);
        after_b = env.line_read(line_index, 3);
        env.wait_idle();
        forwarded += env.forwarded(after_b);
        if ((round % 20) == 19) begin
          note($sformatf("forward: %0d rounds, %0d reads after B forwarded", round + 1, forwarded));
        end
      end
      if (forwarded == 0) begin
        report_error("no read was forwarded from a write entry");
      end
      env.finish();
    endtask
  endclass

  // Per-ID order with every ID, and same-ID reads of unequal latency
  class test_many_ids extends lmc_test;
    virtual task run();
      env.boot();
      fill_lines(0, 512);
      env.traffic.window_lines = 512;
      env.traffic.id_count     = 256;
      random_traffic(1500, 128);
      env.wait_idle();

      // A row miss followed by row hits under one ID
      env.axi.rready_percent = 60;
      for (int round = 0; round < 100; round++) begin
        int unsigned id;
        id = $urandom % 4;
        void'(env.line_read(line_at(1, 3, 100 + round, 5), id));
        void'(env.line_read($urandom % 512, id));
        void'(env.line_read($urandom % 512, id + 4));
        void'(env.line_read($urandom % 512, id));
        while (env.axi.reads_open >= 48) begin
          env.board.core_cycles(1);
        end
      end
      env.finish();
    endtask
  endclass

  // DECERR beyond the configured capacity
  class test_decerr extends lmc_test;
    virtual task run();
      lmc_axi_txn txn;
      env.cfg.capacity_log2 = 5;
      env.boot();
      fill_lines(0, 32);
      for (int round = 0; round < 60; round++) begin
        txn       = new();
        txn.write = round % 2;
        txn.id    = $urandom % 8;
        txn.size  = 6;
        txn.burst = 1;
        txn.len   = 1 + ($urandom % 5);
        txn.addr  = longint'(32 - ($urandom % 3) - 1) << 6;
        case (round % 6)
          2: begin
            txn.addr  = (longint'(1) << 30) + (longint'($urandom % 1024) << 6);
            txn.burst = $urandom % 2;
            txn.len   = $urandom % 4;
          end
          3: begin
            txn.size = 3;
            txn.len  = 15;
            txn.addr = (longint'(31) << 6) + 8 * ($urandom % 4);
          end
          4: begin
            txn.burst = 2;
            txn.len   = 3;
            txn.addr  = longint'(32 + 4 * ($urandom % 8)) << 6;
          end
          default: begin
          end
        endcase
        if (txn.write) begin
          env.traffic.fill(txn);
        end
        env.axi.send(txn);
        if (chance(50)) begin
          void'(env.line_read($urandom % 32, 9));
        end
      end
      env.wait_idle();
      for (int line_index = 0; line_index < 32; line_index++) begin
        void'(env.line_read(line_index, 10));
      end
      env.wait_idle();

      // One count per access: a FIXED burst is one access, the others one a line
      for (int round = 0; round < 6; round++) begin
        logic [31:0] count_before;
        logic [31:0] count_after;
        env.apb.read(REG_ERR_DECERR, count_before);
        txn       = new();
        txn.write = round % 2;
        txn.id    = 11;
        txn.size  = 6;
        txn.burst = round / 2;
        txn.len   = 3;
        txn.addr  = longint'(64) << 6;
        if (txn.write) begin
          env.traffic.fill(txn);
        end
        env.axi.send(txn);
        env.wait_done(txn);
        env.apb.read(REG_ERR_DECERR, count_after);
        note($sformatf("decerr: %s burst type %0d beyond the capacity counts %0d", choose(txn.write, "write", "read"),
                       txn.burst, count_after - count_before));
        if (count_after - count_before != ((txn.burst == 0) ? 1 : 4)) begin
          report_error($sformatf("%s beyond the capacity raised ERR_DECERR by %0d, expected %0d", txn.describe(),
                                 count_after - count_before, (txn.burst == 0) ? 1 : 4));
        end
      end
      env.finish();
    endtask
  endclass

  // Exclusive accesses complete as normal ones with OKAY
  class test_exclusive extends lmc_test;
    virtual task run();
      lmc_axi_txn txn;
      env.boot();
      env.traffic.window_lines = 64;
      env.traffic.lock_percent = 100;
      env.traffic.beyond_percent = 0;
      for (int round = 0; round < 200; round++) begin
        txn = env.traffic.make(round % 2);
        env.axi.send(txn);
        if ((round % 2) == 1) begin
          env.wait_done(txn);
          txn = env.line_read(txn.line_of(0), 3);
          txn.lock = 1'b1;
        end
      end
      env.wait_idle();
      env.finish();
    endtask
  endclass

  // Partial writes to a line in the cycles around its write issue, under write drain
  class test_partial_merge_at_issue extends lmc_test;
    virtual task run();
      int unsigned peak;
      env.boot();
      env.axi.no_backpressure();
      for (int round = 0; round < 40; round++) begin
        longint line_index;
        int     first_partial;
        line_index    = 1000 + round;
        first_partial = $urandom % 60;
        void'(env.line_write(line_index, random_line(), '1, 0));
        for (int index = 0; index < 80; index++) begin
          if (index >= first_partial && index < first_partial + 4) begin
            logic [LMC_AXI_STRB_WIDTH-1:0] strb;
            strb = (index % 2) ? mixed_strobes(2) : ({{56{1'b0}}, 8'h0F} << (8 * ($urandom % 8)));
            void'(env.line_write(line_index, random_line(), strb, 1 + index % 3));
          end
          void'(env.line_write(4096 + ($urandom % 8192), random_line(), '1, 7));
          if ((index % 2) == 0) begin
            void'(env.line_read(line_at($urandom % 4, $urandom % 16, 600 + $urandom % 1000, $urandom % 64), 9));
          end
        end
        env.wait_idle();
        void'(env.line_read(line_index, 4));
        if ((round % 10) == 9) begin
          note($sformatf("merge at issue: %0d rounds", round + 1));
        end
      end
      write_queue_peak(peak);
      note($sformatf("write queue peak occupancy %0d", peak));
      if (peak < env.cfg.wr_high_mark) begin
        report_error($sformatf("write drain never started: peak occupancy %0d", peak));
      end
      env.finish();
    endtask
  endclass

  // A full write pinned by a forwarding read, then a partial write whose fill must not read stale DRAM
  class test_pinned_fill extends lmc_test;
    virtual task run();
      lmc_axi_txn  forward;
      int unsigned forwarded;
      forwarded = 0;
      env.boot();
      env.axi.no_backpressure();
      for (int round = 0; round < 40; round++) begin
        longint line_index;
        line_index = 3000 + round;
        void'(env.line_write(line_index, random_line(), '1, 0));
        env.wait_queues_empty();

        // Keep the scheduler in read mode with row misses elsewhere
        for (int index = 0; index < 24; index++) begin
          void'(env.line_read(line_at($urandom % 4, $urandom % 16, 500 + $urandom % 1000, $urandom % 64), 9));
        end
        void'(env.line_write(line_index, random_line(), '1, 1));
        env.board.core_cycles($urandom % 3);
        forward = env.line_read(line_index, 2);
        while (forward.request_cycle < 0) begin
          env.board.core_cycles(1);
        end
        env.board.core_cycles($urandom % 4);
        void'(env.line_write(line_index, random_line(), mixed_strobes(2), 3));
        env.wait_idle();
        forwarded += env.forwarded(forward);
        void'(env.line_read(line_index, 4));
        env.wait_idle();
        if ((round % 10) == 9) begin
          note($sformatf("pinned fill: %0d rounds, %0d reads forwarded from the pinned write", round + 1, forwarded));
        end
      end
      if (forwarded == 0) begin
        report_error("no read was forwarded, so no write entry was pinned");
      end
      env.finish();
    endtask
  endclass

  // Reads after an 8-byte write and after a write with every strobe clear
  class test_narrow_write_read extends lmc_test;
    virtual task run();
      lmc_axi_txn txn;
      env.boot();
      env.axi.gap_percent = 0;
      env.axi.max_delay   = 0;
      for (int round = 0; round < 80; round++) begin
        longint line_index;
        line_index = 5000 + round;
        void'(env.line_write(line_index, random_line(), '1, 0));
        if (round % 2) begin
          env.wait_queues_empty();
        end
        txn       = new();
        txn.write = 1'b1;
        txn.id    = 1;
        txn.burst = 1;
        txn.len   = 0;
        if ((round % 4) < 2) begin
          txn.size = 3;
          txn.addr = (line_index << 6) + 8 * ($urandom % 8);
          env.traffic.partial_percent = 0;
          env.traffic.empty_percent   = 0;
          env.traffic.fill(txn);
        end else begin
          txn.size = 6;
          txn.addr = line_index << 6;
          txn.data.push_back(random_line());
          txn.strb.push_back('0);
        end
        env.axi.send(txn);
        if (chance(50)) begin
          void'(env.line_read(line_index, 2));
        end
        env.wait_done(txn);
        void'(env.line_read(line_index, 3));
        env.wait_idle(5000);
        if ((round % 20) == 19) begin
          note($sformatf("narrow write then read: %0d rounds", round + 1));
        end
      end
      env.finish();
    endtask
  endclass

  // Partial writes, then a write drain that starts while their fills are in flight
  class test_fill_during_drain extends lmc_test;
    virtual task run();
      int unsigned peak;
      env.boot();
      env.axi.no_backpressure();
      for (int round = 0; round < 20; round++) begin
        longint first;
        first = 20000 + 64 * round;
        for (int index = 0; index < 16; index++) begin
          void'(env.line_write(first + index, random_line(), '1, 0));
        end
        env.wait_queues_empty();
        for (int index = 0; index < 16; index++) begin
          void'(env.line_write(first + index, random_line(), mixed_strobes(2), 1));
        end
        for (int index = 0; index < 64; index++) begin
          void'(env.line_write(40000 + ($urandom % 8192), random_line(), '1, 2));
          if ((index % 2) == 0) begin
            void'(env.line_read(line_at($urandom % 4, $urandom % 16, 600 + $urandom % 1000, $urandom % 64), 9));
          end
        end
        env.wait_idle();
        for (int index = 0; index < 16; index++) begin
          void'(env.line_read(first + index, 3));
        end
        if ((round % 5) == 4) begin
          note($sformatf("fill during drain: %0d rounds", round + 1));
        end
      end
      write_queue_peak(peak);
      note($sformatf("write queue peak occupancy %0d", peak));
      if (peak < env.cfg.wr_high_mark) begin
        report_error($sformatf("write drain never started: peak occupancy %0d", peak));
      end
      env.finish();
    endtask
  endclass

endpackage
