# Loimaa-MC timing constraints

# Core clock 333 MHz, APB clock 200 MHz, asynchronous to each other
set core_period 3000
set apb_period  5000

create_clock -name clk -period $core_period [get_ports clk]
set apb_ports [get_ports -quiet apb_*]
if {[llength [get_ports -quiet pclk]] > 0} {
  create_clock -name pclk -period $apb_period [get_ports pclk]
  set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks pclk]
}

# Hold margins in ps, the same for every port
set input_min  20
set output_min 20

# Default budget of a port: 40 % of the period outside the block
set outside_share 0.4

# Interfaces between units that get their own split of the core period. Each row
# names the ports and the share of the period used on the driving side (clock edge
# to the port). A block that drives the port must deliver it within that share, and
# a block that receives it gets the rest, so both layouts add up to one period.
set interfaces {
  {cfg* 0.1
    "The cfg bus comes straight from the active configuration registers and changes
     only at a commit, with the request path empty, so it is timed as leaving a flop
     and crossing the channel."}
  {regs_all_cfg* 0.1
    "Same bus at its source. Its output budget checks that it is driven from flops."}
  {sched_all_cmd* 0.1
    "The issue register drives the PHY pins directly, so the receivers get all but
     its clock-to-output delay and the wire across the channel."}
  {sched_queue_pick* 0.6
    "Stage 2 of the scheduler decides the pick combinationally in the cycle that loads
     the issue register. The masks, the oldest-first pick and the field multiplexer
     need the larger share. The queue only decodes the entry to free it and updates
     row-hit bits."}
  {{map_queue_req* map_queue_valid} 0.1
    "The address-map output register feeds the enqueue and, on the idle fast path,
     stage 2 directly. The scheduler gets nearly the whole period for the fast-path
     compare and pick."}
  {{queue_map_rd_ready queue_map_wr_ready queue_map_ready} 0.1
    "Per-direction ready is registered in the queue."}
  {{queue_sched_rd_ent* queue_sched_wr_ent* queue_sched_rd_count* queue_sched_wr_count*
    queue_sched_rd_free* queue_sched_rd_older* queue_sched_wr_older* queue_sched_rd_due*
    queue_sched_wr_due*} 0.1
    "Every field of the queue view is a register, so stage 1 of the scheduler gets the
     period less the fan-out of the 64-entry bus."}
  {sched_queue_wr_closed* 0.1
    "The closed set of write entries is a scheduler register."}
  {{bank_sched_*_ok* bank_sched_chan_ok*} 0.45
    "The bank engine decodes readiness combinationally from its timers, the active
     timing set and the command in the issue register, for the cycle in which stage 2
     uses it, and stage 1 of the scheduler registers it per entry. The bank engine
     needs about 1,250 ps of the period."}
  {phy_slot_rd_beat* 0.45
    "The PHY interface passes the read lanes from its pins to the slot engine through
     one gate, so the driving side holds the pins' own 40 % and that gate. The slot
     engine decodes the lanes at its input and registers the decoded beats."}
  {slot_host_early_cpl* 0.7
    "The last beat of a burst is decoded at the PHY pins and assembled into the line
     that the host port loads into its R register in the same cycle, so the path is
     timed whole at the top. The slot engine needs about 850 ps after the pins' 40 %,
     and the host port gets the rest."}
  {{slot_all_cpl* slot_scrub_addr*} 0.5
    "The completion is assembled from the decoded capture register of the slot engine
     and loaded into the R register, the queue and the scrubber. The host port needs
     about 1,050 ps from the tag to the head of its read tags, so the period is split
     evenly."}
  {slot_host_early_next* 0.4
    "The slot engine names the tag of the next cycle's early completion from its
     calendar and read records. The read tags look it up over their 64 tags and
     register the head and last-beat flags, with the promotion of this cycle's retire
     behind the fire, so they get the larger share. The read data only registers the
     valid."}
  {tags_data_bypass_* 0.15
    "The bypass flags are registers in the read tags behind a two-way select by a
     register."}
  {data_tags_bypass_fire 0.7
    "The read data ANDs registered flags with the R channel's ready and the valid of
     slot_all_cpl, so the fire settles within the share of slot_all_cpl and a few
     gates. The fire sets only valid flags there. The read tags need the rest to
     retire and promote behind the fire over their 64 tags."}
  {split_tags_* 0.65
    "Inside the host port, the read splitter works out each access from the AR channel
     combinationally and the read tags only write it into the allocated tag, so the
     splitter gets the larger share of the period after the AXI input delay."}
  {{host_map_rd* host_map_wr*} 0.1
    "The read and write accesses leave the host port from its output registers."}
  {{scrub_map_req* seq_map_copy_req*} 0.3
    "The scrubber and the copy engine build their request from registers through a
     select whose control fans out to the 512-bit data field, which takes about 900 ps
     with its buffer tree. The address map needs about 2,000 ps for the map, the
     sparing compare and its output register."}
  {regs_map_spare_raddr* 0.1
    "The index of a sparing-table read is a register in the register block."}
  {map_regs_spare_rdata* 0.8
    "The register block loads the table entry straight into a register, so the address
     map gets most of the period for its read multiplexer over the 32 table entries."}
  {{host_seq_idle map_seq_idle queue_seq_empty scrub_seq_idle} 0.1
    "The safe-point flags are registers in their units."}
  {{limits* layer_enable ccd_enable} 0.1
    "Inside the bank engine, the derived limits are registers per timing set behind a
     select by the active set, and the layer enables come from the boot configuration."}
  {chan_ok_next 0.2
    "Inside the bank engine, the channel flag is decoded from the issue register and the
     power-state and exit timers in a few gates."}
  {{row_cmd* col_cmd*} 0.15
    "Inside the bank engine, each layer engine takes its command from the issue register
     through a layer compare and a two-way select, which the engine's glue spends after
     the issue register's own share."}
  {closed_next 0.55
    "Inside the bank engine, the closed flags of the layer engines meet only an AND
     across layers before the register of the closed flag for the quiesce handshake,
     so the layer engine gets the larger share."}
  {{act_ok* pre_ok* rd_ok* wr_ok* refpb_ok* refab_ok* idle_next prea_next} 0.45
    "The layer engine's readiness leaves the bank engine as bank_sched_*_ok without
     further logic, or through only an AND across layers, so it has the budget of
     bank_sched_*_ok."}
  {{init_sched_cmd* init_sched_quiesce pwr_sched_cmd* pwr_sched_quiesce bank_sched_powerdown
    ref_sched_req*} 0.1
    "Stage 2 of the scheduler and its issue enable read the maintenance commands,
     the quiesce holds, the power-down flag and the refresh requests with no logic in
     front, so they are registers in the PHY interface, the bank engine and the
     refresh and power unit."}
  {{seq_sched_cmd* seq_sched_quiesce} 0.1
    "The sequencer loads its SRE, SRX and MRW command and its quiesce hold into
     registers, because stage 2 and the issue enable read them like the other
     maintenance commands."}
  {{bank_pwr_powerdown bank_pwr_selfrefresh} 0.1
    "The power state has one copy, the power-down and self-refresh flops of the bank
     engine, which leave it without logic. The refresh and power unit, the sequencer
     and the PHY interface read them in place of a copy of their own."}
  {pwr_all_active 0.1
    "The active flag of the refresh and power unit is a register. The sequencer and
     the PHY interface AND it with the power-state flags of the bank engine."}
  {bank_init_quiet 0.45
    "The PDE readiness of the bank engine is decoded like bank_sched_*_ok, and the
     PHY interface registers it at once for the retrain grant."}
  {{host_pwr_wake host_sched_wake} 0.45
    "Timing exception for power-down exit. The AXI address valids reach the port-0
     command register of the scheduler through one OR gate in the host port, the only
     path from the AXI inputs to the issue register. It lets PDX follow ARVALID or
     AWVALID by one cycle, so tXP overlaps the request pipeline and the idle read
     latency from power-down stays within its budget, and it withholds a PDE or an
     idle SRE that was decided a cycle before the valid. The driving side holds the
     AXI input delay and the gate, and the scheduler ANDs the wake with registered
     flags only."}
  {{phy_seq_rate_ack phy_pwr_temp_rate*} 0.1
    "The PHY status inputs are registered at the boundary of the PHY interface and
     reach the sequencer and the refresh and power unit from those flops."}
}

# Time ports against the clock at one register of the block, so that after clock tree
# synthesis they see the same insertion delay at every corner as a neighbouring block would
proc port_budget { clock period share inputs outputs } {
  global input_min output_min
  set reference [lindex [all_registers -clock $clock -clock_pins] 0]
  if {[llength $inputs] > 0} {
    set_input_delay -max [expr {$share * $period}] -clock $clock -reference_pin $reference \
      $inputs
    set_input_delay -min $input_min -clock $clock -reference_pin $reference $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max [expr {(1.0 - $share) * $period}] -clock $clock \
      -reference_pin $reference $outputs
    set_output_delay -min $output_min -clock $clock -reference_pin $reference $outputs
  }
}

# Split the ports by clock
set in_ports  [delete_from_list [all_inputs] [get_ports -quiet {clk pclk rst_n preset_n}]]
set out_ports [all_outputs]
set core_in   [delete_from_list $in_ports $apb_ports]
set core_out  [delete_from_list $out_ports $apb_ports]

# PHY inputs. Every status input ends at a flop in lmc_phy_if. The read lanes do not,
# because the idle read latency has no cycle for a pin register. They are decoded at
# the pins, and the last beat of a burst is loaded into the R register in its own
# cycle (slot_host_early_cpl above). Both keep the default budget at the top.

# Give every port the default budget first
port_budget clk $core_period $outside_share $core_in {}
port_budget clk $core_period [expr {1.0 - $outside_share}] {} $core_out
if {[llength $apb_ports] > 0} {
  port_budget pclk $apb_period $outside_share [delete_from_list $apb_ports $out_ports] {}
  port_budget pclk $apb_period [expr {1.0 - $outside_share}] {} \
    [delete_from_list $apb_ports $in_ports]
}

# Replace it on the interfaces between units
foreach interface $interfaces {
  lassign $interface patterns share
  set ports [get_ports -quiet $patterns]
  port_budget clk $core_period $share [delete_from_list $ports $out_ports] \
    [delete_from_list $ports $in_ports]
}

# Drive inputs from a small buffer and load outputs with about four BUFx4f inputs
# (3.9 fF), so that high-fanout ports are not timed as ideal
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $in_ports
set_load 3.9 $out_ports

# Resets. At the top the reset ports only clear the two reset synchronizers, whose
# release is timed from their own flops, so the ports are false paths. A unit gets its
# reset from a synchronizer flop, so its release is timed like any other flop output
# and the layout checks recovery and removal.
set reset_ports [get_ports -quiet {rst_n preset_n}]
if {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) == "lmc_top"} {
  set_false_path -from $reset_ports
} else {
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_ports
  port_budget clk $core_period 0.1 [get_ports -quiet rst_n] {}
  if {[llength [get_ports -quiet pclk]] > 0} {
    port_budget pclk $apb_period 0.1 [get_ports -quiet preset_n] {}
  }
}
