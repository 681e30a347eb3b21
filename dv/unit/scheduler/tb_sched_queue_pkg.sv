// Scheduler testbench queue model

package tb_sched_queue_pkg;
  import lmc_pkg::*;

  // One queue entry as the model keeps it
  typedef struct {
    bit          alloc;
    bit          valid;
    bit          fill;
    int          bank;
    int unsigned row;
    int unsigned col;
    bit          qos;
    longint      enq;
    longint      seq;
    longint      wake;
    longint      release_at;
    bit          picked;
  } tb_entry_t;

  // Traffic settings of one phase
  class traffic_knobs;
    int rd_pct       = 40;
    int wr_pct       = 30;
    int fill_pct     = 15;
    int wait_pct     = 10;
    int qos_pct      = 20;
    int banks_used   = 6;
    int rows_used    = 3;
    int layers_used  = 8;
    int retire_delay = 6;
    int fill_delay   = 20;
    int wr_max       = 0;
  endclass

  class queue_model;
    int           rd_entries;
    int           wr_entries;
    tb_entry_t    rd            [];
    tb_entry_t    wr            [];
    longint       next_seq;
    traffic_knobs knobs;
    int           layers;
    bit           merged;
    longint       worst_rd_wait;
    longint       worst_wr_wait;
    longint       issued_rd;
    longint       issued_wr;
    longint       issued_fill;

    function new(int rd_count, int wr_count);
      rd_entries = rd_count;
      wr_entries = wr_count;
      rd         = new[rd_count];
      wr         = new[wr_count];
      knobs      = new();
      reset();
    endfunction

    function void reset();
      foreach (rd[i]) begin
        rd[i] = '{default: 0};
      end
      foreach (wr[i]) begin
        wr[i] = '{default: 0};
      end
      next_seq      = 1;
      worst_rd_wait = 0;
      worst_wr_wait = 0;
      issued_rd     = 0;
      issued_wr     = 0;
      issued_fill   = 0;
    endfunction

    function int free_slot(bit write);
      int start;
      int count;
      count = write ? wr_entries : rd_entries;
      start = $urandom_range(count - 1);
      for (int n = 0; n < count; n++) begin
        int i;
        i = (start + n) % count;
        if (write ? !wr[i].alloc : !rd[i].alloc) begin
          return i;
        end
      end
      return -1;
    endfunction

    function tb_entry_t make_entry(longint now, bit write);
      tb_entry_t e;
      int        layer;
      e = '{default: 0};
      e.alloc = 1;
      layer = merged ? 0 :
          $urandom_range(((knobs.layers_used < layers) ? knobs.layers_used : layers) - 1);
      e.bank = layer * 16 + $urandom_range(knobs.banks_used - 1);
      e.row = $urandom_range(knobs.rows_used - 1);
      e.col = $urandom_range(63);
      e.qos = ($urandom_range(99) < knobs.qos_pct);
      e.enq = now;
      e.seq = next_seq++;
      e.fill = write && ($urandom_range(99) < knobs.fill_pct);
      e.wake = now;
      if (write && $urandom_range(99) < knobs.wait_pct) begin
        e.wake = now + $urandom_range(1, 12);
      end
      e.valid = (e.wake <= now);
      return e;
    endfunction

    // Add one entry at a chosen bank and row (directed tests)
    function int add(longint now, bit write, bit fill, int bank, int unsigned row, bit qos);
      int i;
      i = free_slot(write);
      if (i < 0) begin
        return -1;
      end
      if (write) begin
        wr[i]       = make_entry(now, 1);
        wr[i].fill  = fill;
        wr[i].bank  = bank;
        wr[i].row   = row;
        wr[i].qos   = qos;
        wr[i].wake  = now;
        wr[i].valid = 1;
      end else begin
        rd[i]      = make_entry(now, 0);
        rd[i].bank = bank;
        rd[i].row  = row;
        rd[i].qos  = qos;
      end
      return i;
    endfunction

    // Random arrivals of this cycle
    function void arrive(longint now);
      if ($urandom_range(99) < knobs.rd_pct) begin
        int i;
        i = free_slot(0);
        if (i >= 0) begin
          rd[i] = make_entry(now, 0);
        end
      end
      if ($urandom_range(99) < knobs.wr_pct && (knobs.wr_max == 0 || wr_count() < knobs.wr_max)) begin
        int i;
        i = free_slot(1);
        if (i >= 0) begin
          wr[i] = make_entry(now, 1);
        end
      end
    endfunction

    // Apply the pick made in the previous cycle and move entries along
    function void advance(longint now, lmc_pick_t pick, bit pick_seen);
      if (pick_seen && pick.valid) begin
        if (pick.src == LMC_SRC_READ) begin
          rd[pick.entry].valid      = 0;
          rd[pick.entry].picked     = 1;
          rd[pick.entry].release_at = now + knobs.retire_delay;
          if (now - 1 - rd[pick.entry].enq > worst_rd_wait) begin
            worst_rd_wait = now - 1 - rd[pick.entry].enq;
          end
          issued_rd++;
        end else begin
          wr[pick.entry].valid  = 0;
          wr[pick.entry].picked = 1;
          if (pick.src == LMC_SRC_FILL) begin
            wr[pick.entry].release_at = now + knobs.fill_delay;
            issued_fill++;
          end else begin
            wr[pick.entry].release_at = now + knobs.retire_delay;
            if (now - 1 - wr[pick.entry].enq > worst_wr_wait) begin
              worst_wr_wait = now - 1 - wr[pick.entry].enq;
            end
            issued_wr++;
          end
        end
      end
      foreach (rd[i]) begin
        if (rd[i].alloc && rd[i].picked && now >= rd[i].release_at) begin
          rd[i] = '{default: 0};
        end
      end
      foreach (wr[i]) begin
        if (wr[i].alloc && wr[i].picked && now >= wr[i].release_at) begin
          if (wr[i].fill) begin
            wr[i].fill   = 0;
            wr[i].picked = 0;
            wr[i].valid  = 1;
          end else begin
            wr[i] = '{default: 0};
          end
        end else if (wr[i].alloc && !wr[i].picked && !wr[i].valid && now >= wr[i].wake) begin
          wr[i].valid = 1;
        end
      end
    endfunction

    // Add a read at the entry the scheduler was told it would take
    function void add_at(longint now, int index, int bank, int unsigned row, int unsigned col);
      rd[index]      = make_entry(now, 0);
      rd[index].bank = bank;
      rd[index].row  = row;
      rd[index].col  = col;
      rd[index].qos  = 0;
    endfunction

    function int rd_count();
      int n;
      n = 0;
      foreach (rd[i]) begin
        if (rd[i].alloc) begin
          n++;
        end
      end
      return n;
    endfunction

    function int wr_count();
      int n;
      n = 0;
      foreach (wr[i]) begin
        if (wr[i].alloc) begin
          n++;
        end
      end
      return n;
    endfunction

    function bit empty();
      foreach (rd[i]) begin
        if (rd[i].alloc) begin
          return 0;
        end
      end
      foreach (wr[i]) begin
        if (wr[i].alloc) begin
          return 0;
        end
      end
      return 1;
    endfunction

    // Oldest valid entry age, to catch starvation
    function longint oldest_valid(longint now);
      longint oldest;
      oldest = 0;
      foreach (rd[i]) begin
        if (rd[i].valid && now - rd[i].enq > oldest) begin
          oldest = now - rd[i].enq;
        end
      end
      foreach (wr[i]) begin
        if (wr[i].valid && now - wr[i].enq > oldest) begin
          oldest = now - wr[i].enq;
        end
      end
      return oldest;
    endfunction
  endclass

endpackage
