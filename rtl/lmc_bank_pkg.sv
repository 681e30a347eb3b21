// Bank engine timing limits

package lmc_bank_pkg;

  import lmc_pkg::*;

  // Counter widths
  localparam int unsigned LMC_BANK_SHORT_W = 8;
  localparam int unsigned LMC_BANK_MID_W   = 9;
  localparam int unsigned LMC_BANK_LONG_W  = 10;

  // Limits of one timing set in counter units.
  // A timer loaded with N-2 at the end of the issue cycle reads zero in the
  // cycle before the first legal cycle, so its zero flag for the next cycle
  // tells two cycles ahead whether the rule allows a command.
  typedef struct packed {
    logic [LMC_BANK_SHORT_W-1:0] rcd;
    logic [LMC_BANK_SHORT_W-1:0] rp;
    logic [LMC_BANK_SHORT_W-1:0] ras;
    logic [LMC_BANK_SHORT_W-1:0] rc;
    logic [LMC_BANK_SHORT_W-1:0] rrd_short;
    logic [LMC_BANK_SHORT_W-1:0] rrd_long;
    logic [LMC_BANK_SHORT_W-1:0] ccd_short;
    logic [LMC_BANK_SHORT_W-1:0] ccd_long;
    logic [LMC_BANK_SHORT_W-1:0] faw;
    logic [LMC_BANK_SHORT_W-1:0] rtp;
    logic [LMC_BANK_SHORT_W-1:0] xp;
    logic [LMC_BANK_SHORT_W-1:0] cke;
    logic [LMC_BANK_SHORT_W-1:0] mrd;
    logic [LMC_BANK_SHORT_W-1:0] read_burst;
    logic [LMC_BANK_SHORT_W-1:0] write_burst;
    logic [LMC_BANK_SHORT_W-1:0] precharge_fire;
    logic [LMC_BANK_MID_W-1:0]   write_recovery;
    logic [LMC_BANK_MID_W-1:0]   wtr_short;
    logic [LMC_BANK_MID_W-1:0]   wtr_long;
    logic [LMC_BANK_LONG_W-1:0]  rfcpb;
    logic [LMC_BANK_LONG_W-1:0]  rfcab;
    logic [LMC_BANK_LONG_W-1:0]  xs;
    logic [LMC_BANK_LONG_W-1:0]  ckesr;
    logic                        read_pre_next;
    logic                        write_pre_next;
  } lmc_bank_limits_t;

  // Subtract two and saturate at zero
  function automatic logic [LMC_BANK_LONG_W-1:0] lmc_bank_less2(input logic [LMC_BANK_LONG_W-1:0] value);
    return (value > LMC_BANK_LONG_W'(2)) ? value - LMC_BANK_LONG_W'(2) : '0;
  endfunction

  // Cycles from the first to the last beat of a burst
  function automatic logic [3:0] lmc_bank_burst_span(
      input logic [1:0] layers_log2,
      input logic       merged,
      input logic       half_rate
  );
    logic [3:0] span;
    if (merged) begin
      span = half_rate ? 4'd1 : 4'd0;
    end else begin
      unique case (layers_log2)
        2'd1:    span = half_rate ? 4'd3 : 4'd1;
        2'd2:    span = half_rate ? 4'd6 : 4'd3;
        default: span = half_rate ? 4'd12 : 4'd6;
      endcase
    end
    return span;
  endfunction

  // Derive the counter limits of one timing set
  // verilator lint_off UNUSEDSIGNAL
  // tREFI, the slot gaps and the rate flag belong to other units
  function automatic lmc_bank_limits_t lmc_bank_limits(
      input lmc_timing_t timing,
      input logic [3:0]  burst_span
  );
    lmc_bank_limits_t            limits;
    logic [LMC_BANK_LONG_W-1:0]  write_end;
    logic [LMC_BANK_LONG_W-1:0]  write_pre;
    logic [LMC_BANK_LONG_W-1:0]  read_end;

    // Sum the distances from the command to the last beat
    write_end = LMC_BANK_LONG_W'(timing.wl) + LMC_BANK_LONG_W'(burst_span);
    write_pre = write_end + LMC_BANK_LONG_W'(timing.t_wr);
    read_end  = LMC_BANK_LONG_W'(timing.rl) + LMC_BANK_LONG_W'(burst_span);

    // Convert every rule to counter units
    limits.rcd            = LMC_BANK_SHORT_W'(lmc_bank_less2(LMC_BANK_LONG_W'(timing.t_rcd)));
    limits.rp             = LMC_BANK_SHORT_W'(lmc_bank_less2(LMC_BANK_LONG_W'(timing.t_rp)));
    limits.ras            = LMC_BANK_SHORT_W'(lmc_bank_less2(LMC_BANK_LONG_W'(timing.t_ras)));
    limits.rc             = LMC_BANK_SHORT_W'(lmc_bank_less2(LMC_BANK_LONG_W'(timing.t_rc)));
    limits.rrd_short      = LMC_BANK_SHORT_W'(lmc_bank_less2(LMC_BANK_LONG_W'(timing.t_rrd_s)));
    limits.rrd_long       = LMC_BANK_SHORT_W'(lmc_bank_less2(LMC_BANK_LONG_W'(timing.t_rrd_l)));
    limits.ccd_short      = LMC_BANK_SHORT_W'(lmc_bank_less2(LMC_BANK_LONG_W'(timing.t_ccd_s)));
    limits.ccd_long       = LMC_BANK_SHORT_W'(lmc_bank_less2(LMC_BANK_LONG_W'(timing.t_ccd_l)));
    limits.faw            = LMC_BANK_SHORT_W'(lmc_bank_less2(LMC_BANK_LONG_W'(timing.t_faw)));
    limits.rtp            = LMC_BANK_SHORT_W'(lmc_bank_less2(LMC_BANK_LONG_W'(timing.t_rtp)));
    limits.xp             = LMC_BANK_SHORT_W'(lmc_bank_less2(LMC_BANK_LONG_W'(timing.t_xp)));
    limits.cke            = LMC_BANK_SHORT_W'(lmc_bank_less2(LMC_BANK_LONG_W'(timing.t_cke)));
    limits.mrd            = LMC_BANK_SHORT_W'(lmc_bank_less2(LMC_BANK_LONG_W'(timing.t_mrd)));
    limits.read_burst     = LMC_BANK_SHORT_W'(lmc_bank_less2(read_end + LMC_BANK_LONG_W'(1)));
    limits.write_burst    = LMC_BANK_SHORT_W'(lmc_bank_less2(write_end + LMC_BANK_LONG_W'(1)));
    limits.write_recovery = LMC_BANK_MID_W'(lmc_bank_less2(write_pre));
    limits.wtr_short      = LMC_BANK_MID_W'(lmc_bank_less2(write_end + LMC_BANK_LONG_W'(timing.t_wtr_s)));
    limits.wtr_long       = LMC_BANK_MID_W'(lmc_bank_less2(write_end + LMC_BANK_LONG_W'(timing.t_wtr_l)));
    limits.rfcpb          = lmc_bank_less2(timing.t_rfcpb);
    limits.rfcab          = lmc_bank_less2(timing.t_rfcab);
    limits.xs             = lmc_bank_less2(timing.t_xs);
    limits.ckesr          = lmc_bank_less2(timing.t_ckesr);

    // The implied precharge of an auto-precharge command counts from its own
    // cycle, so its tRP timer starts one unit higher than an explicit PRE.
    limits.precharge_fire = (timing.t_rp != '0) ? timing.t_rp - 8'd1 : '0;
    limits.read_pre_next  = (timing.t_rtp <= 8'd1);
    limits.write_pre_next = (write_pre <= LMC_BANK_LONG_W'(1));
    return limits;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
