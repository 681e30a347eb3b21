# Loimaa-MC port budgets

# Clocks and resets, which have their own rule in the constraints
set clock_names {clk pclk}
set reset_names {rst_n preset_n}

# Pins of lmc_top, which keep 40 % of the period outside the block. A unit that
# owns a pin (the AXI channels, the APB slave, the PHY pins) times it the same way.
set pin_patterns {
  axi_* apb_* phy_row_* phy_col_* phy_wr_* phy_rd_* phy_frame_start phy_init_done
  phy_train_* phy_retrain_* phy_rate_* phy_temp_rate irq
}
set pin_outside_share 0.4

# Interfaces between units. Each row names the ports and the share of the period
# used on the driving side, from the clock edge to the port. A block that drives
# the port must deliver it within that share, and a block that receives it gets the
# rest, so both sides of a path add up to one period. Every port of a block that is
# not a clock, a reset or a pin must match exactly one row.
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
  {{queue_map_rd_ready queue_map_wr_ready} 0.1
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
  {slot_host_early_cpl* 0.8
    "The last beat of a burst is decoded at the PHY pins and assembled into the line
     that the host port loads into its R register in the same cycle, so the path is
     timed whole at the top. The slot engine needs about 900 ps after the 45 % of
     phy_slot_rd_beat, and the host port only selects the line and its response into
     the R register."}
  {{slot_all_cpl* slot_scrub_addr*} 0.5
    "The completion is assembled from the decoded capture register of the slot engine
     and loaded into the R register, the queue and the scrubber. The host port needs
     about 1,050 ps from the tag to the head of its read tags, so the period is split
     evenly."}
  {slot_host_early_next* 0.55
    "The slot engine names the tag of the next cycle's early completion from its
     calendar and read records, about 1,150 ps after the configuration. The read tags
     look it up over their 64 tags and register the head and last-beat flags, with the
     promotion of this cycle's retire behind the fire, in about 500 ps. The read data
     only registers the valid."}
  {tags_data_bypass_* 0.15
    "The bypass flags are registers in the read tags behind a two-way select by a
     register."}
  {data_tags_bypass_fire 0.7
    "The read data ANDs registered flags with the R channel's ready and the valid of
     slot_all_cpl, so the fire settles within the share of slot_all_cpl and a few
     gates. The fire sets only valid flags there. The read tags need the rest to
     retire and promote behind the fire over their 64 tags."}
  {{split_tags_id split_tags_last_beat split_tags_burst_end split_tags_decerr} 0.65
    "Inside the host port, the read splitter works out each access from the AR channel
     combinationally and the read tags only write it into the allocated tag, so the
     splitter gets the larger share of the period after the AXI input delay."}
  {split_tags_alloc 0.7
    "Inside the host port, the allocation leaves the read splitter a few gates after
     tags_split_available, which the read tags deliver at 60 %, and enables the write
     of the allocated tag."}
  {{host_map_rd* host_map_wr*} 0.1
    "The read and write accesses leave the host port from its output registers."}
  {scrub_map_req* 0.25
    "The scrubber builds its request from registers through a select whose control
     fans out to the 512-bit data field, which takes about 600 ps with its buffer tree
     after layout. The address map needs about 2,150 ps for the map, the sparing
     compare, the request select and its output register."}
  {seq_map_copy_req* 0.22
    "The copy engine builds its request from registers through a select of its read
     and write halves, about 500 ps after layout. The address map needs about 2,300 ps
     after detailed route for the map, the sparing compare, the request select and its
     output register."}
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
  {{act_ok* pre_ok rd_ok* wr_ok* refpb_ok* refab_ok* idle_next prea_next} 0.45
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
  {{cdc_regs_req cdc_regs_write cdc_regs_addr cdc_regs_wdata regs_cdc_ack regs_cdc_rdata
    regs_cdc_error} 0.1
    "The APB crossing and the register block drive these from registers and capture
     them in registers. The payload and the response also have a maximum delay of one
     clk period between the two clock domains."}
  {{host_regs_decerr init_regs_state pwr_regs_debt queue_regs_err queue_regs_rd_count
    queue_regs_wr_count scrub_regs_err seq_regs_spare_done slot_regs_data_slots
    slot_regs_err slot_regs_total_slots} 0.1
    "Status, counts and error events for the register block are registers in their
     units."}
  {{regs_init_start regs_map_spare_wr regs_seq_commit regs_seq_spare_start} 0.1
    "The commands of the register block are registers."}
  {{bank_all_closed bank_all_open host_pwr_idle host_queue_fwd_ready init_all_done
    init_host_open init_seq_training map_pwr_idle map_seq_copy_restart map_seq_restart_col
    pwr_sched_yield queue_host_wr_ack queue_sched_rd_same queue_sched_rw_same
    queue_sched_wr_same queue_slot_rtag queue_slot_rtag_valid sched_pwr_idle scrub_map_valid
    seq_host_hold seq_init_switch seq_map_copy_valid seq_map_copy_window seq_pwr_block
    slot_phy_wr_beat} 0.1
    "Registers in the driving unit, some behind at most two gates (the open flags of the
     layer engines ORed in the bank engine, the forward ready of the read data)."}
  {queue_all_fwd 0.15
    "The forward ready of each read entry, decoded from the fill registers of the forward
     unit in a few gates, and registered by the read data."}
  {bank_all_open_row 0.15
    "The open rows of the layer engines are registers, selected per bank in the bank
     engine. The queue, the scheduler and the slot engine compare them with the rows of
     their requests."}
  {{slot_sched_rd_ok slot_sched_wr_ok} 0.6
    "The slot engine decodes them combinationally from its issue register and the active
     timing set, through the slot arithmetic and the gap compares, in about 25 logic
     levels (about 1,500 ps). Stage 1 of the scheduler selects them by direction, ANDs
     them into the column candidates and registers them per entry, which takes about
     400 ps in the candidacy units behind a port-sized die."}
  {map_host_rd_ready 0.5
    "The read grant of the address map's request select, decoded from the queue's ready
     and the competing requests. The read splitter takes it into its accept and burst
     registers."}
  {map_host_wr_ready 0.55
    "The write grant of the same select. The write path of the host port takes it into
     its accept registers."}
  {map_seq_copy_ready 0.5
    "The copy grant of the same select, about 1,000 ps after the copy request. The copy
     engine decides its next request and its sparing-table write from it."}
  {map_scrub_ready 0.8
    "The scrub grant of the same select. The scrubber only loads its next state."}
  {seq_map_spare_wr 0.8
    "The copy engine builds the sparing-table write from map_seq_copy_ready in about 12
     levels (about 600 ps), and the address map decodes the entry and writes it into
     the table (about 600 ps)."}
  {seq_regs_commit_apply 0.65
    "The apply step of the sequencer is decoded from its state and the safe-point flags.
     The register block loads the active configuration with it."}
  {seq_regs_busy 0.35
    "Decoded from the state register of the sequencer, and read into the status word."}
  {sched_all_quiesced 0.5
    "The scheduler ANDs its quiesce hold, bank_all_closed and the empty issue stages.
     The PHY interface decides its next state from it."}
  {{sched_init_ready sched_pwr_ready} 0.7
    "Grants of stage 2 to the maintenance commands, which the wake input can withdraw.
     The PHY interface and the refresh and power unit advance their state with them."}
  {sched_seq_ready 0.65
    "The grant of stage 2 to the sequencer's command. The sequencer advances its state
     with it."}
  {pwr_init_debt_clear 0.55
    "The refresh and power unit ANDs the cleared debts of the layers. The PHY interface
     decides its training state from it."}
  {init_pwr_training 0.85
    "Decoded from the next training state of the PHY interface, which reads
     sched_all_quiesced and pwr_init_debt_clear, and registered at once in the refresh
     and power unit."}
  {pwr_regs_state 0.4
    "Encoded from bank_pwr_powerdown and bank_pwr_selfrefresh in one gate, and decoded
     into the status word of the register block."}
  {slot_phy_frame_start 0.3
    "The frame start of the slot engine is combinational from the active configuration in
     the cycle of a frame restart. The PHY interface passes it to phy_frame_start through
     one gate, and that pin keeps its 40 %."}
  {queue_slot_wline 0.85
    "The write line of the issued entry comes from the data buffer's read port and the
     queue's merge. The slot engine only registers it."}
  {{capacity_log2 qos_threshold data_enable} 0.1
    "Inside the host port, configuration fields and init_host_open pass to the
     submodules without logic."}
  {accept_enable 0.15
    "Inside the host port, init_host_open and seq_host_hold meet in one gate."}
  {split_burst_valid 0.1
    "Inside the host port, a register of the read splitter."}
  {{data_tags_complete data_tags_complete_resp data_tags_complete_tag} 0.3
    "Inside the host port, the completions of the read data, decoded from its capture
     registers in about 14 levels. The read tags only write them into the done and
     response flags of the tag."}
  {data_tags_select_enable 0.35
    "Inside the host port, the read data decodes the enable of the next pick from its
     capture registers in a few gates."}
  {tags_split_available 0.6
    "Inside the host port, the read tags find a free tag over their 64 tags. The read
     splitter ANDs it into its accept and allocation."}
  {tags_data_pick_valid 0.6
    "Inside the host port, the read tags pick the next tag to return over their 64 tags.
     The read data ANDs the valid into the bypass fire and registers the pick."}
  {{tags_data_pick_burst_end tags_data_pick_id tags_data_pick_last_beat tags_data_pick_resp
    tags_data_pick_tag tags_split_tag} 0.85
    "Inside the host port, the fields of the picked and the free tag are selected after
     the picks over 64 tags. The read data and the read splitter only register them."}
  {{split_decerr_event write_decerr_event} 0.8
    "Inside the host port, the read splitter and the write path decode the DECERR events
     from the address channels. The glue sums them into the count register."}
  {write_idle_next 0.85
    "Inside the host port, the next idle flag of the write path is combinational from
     its channels, and the glue registers host_seq_idle from it."}
  {{open_q open_row_q} 0.1
    "Inside the bank engine, registers of the layer engine."}
  {{capture_beats capture_owner cycle_count slot_base merged} 0.1
    "Inside the slot engine, registers and a boot field passed to the write and read
     sides without logic."}
  {{beats_log2 layer_mask read_latency step_log2 write_latency} 0.15
    "Inside the slot engine, the slot geometry and the latencies are decoded from the
     active timing set and the boot configuration in a few gates."}
  {read_room 0.35
    "Inside the slot engine, the read side compares its record count in a few levels,
     and the glue ANDs it into slot_sched_rd_ok."}
  {pins_slice_beat 0.6
    "Inside the read side of the slot engine, the lanes decoded at the pins, about ten
     levels of SECDED decoding and the missing-beat marking after phy_slot_rd_beat (45 %).
     The data slices load them into the capture register and select them into the early
     line."}
  {{control_pins_missing control_slice_capture_load} 0.5
    "Inside the read side, the calendar entry of each lane at the pins met by the valid of
     phy_slot_rd_beat (45 %) in one gate. The glue marks the decoded lane with it, and the
     data slices take it as the load enable of the capture register."}
  {control_slice_held_write 0.2
    "Inside the read side, the write enables of the held beats, decoded from the registered
     expected beats and the organization. The data slices select a captured lane into each
     held beat."}
  {{control_slice_line_select control_slice_line_held control_slice_line_layer} 0.25
    "Inside the read side, the beats of the completed line, found in the registered expected
     beats by the id of the burst whose last beat is captured. The data slices select the
     capture lanes and the held beats with them."}
  {{control_slice_early_pins_select control_slice_early_capture_select
    control_slice_early_held} 0.45
    "Inside the read side, the beats of the early line, from the calendar read at slot_base
     (10 %) and compared with the registered id of the early completion in about 18 levels,
     which arrived at 37 % after global route. The data slices AND them with the lanes at
     the pins, which arrive later (60 %)."}
  {control_slice_early_layer 0.1
    "Inside the read side, the layer register of the early completion, which selects the
     held beats of the early line."}
  {{slice_read_line slice_control_line_flags} 0.45
    "Inside the read side, the completed line, a few levels of selects in the data slices
     after the 25 % selects. The glue wires it into slot_all_cpl (50 %) behind an OR of the
     missing flags, and the read control classifies its flags into the register of
     slot_regs_err."}
  {slice_read_early 0.75
    "Inside the read side, the early line, selected in the data slices from the lanes at
     the pins (60 %) in about four levels. The glue wires it into slot_host_early_cpl
     (80 %) behind an OR of the missing flags."}
  {place_beat 0.2
    "Inside the slot engine, the write side passes the read data of its line RAM (about
     220 ps from the clock) and the mask register to the ring slices without logic, and
     the layer two gates after layer_mask (15 %). A slice fans each bit out to 32 slot
     loads and four lane bypasses and needs about four gate levels."}
  {place_write 0.45
    "Inside the slot engine, the write side works out the slot of each later beat from
     the placement registers, slot_base and the slot geometry (15 %) through two 5-bit
     adds and a 32-way decode, about 16 gate levels, and drives four slices. A slice ORs
     the four selects of a slot into its load enable and picks the beat in about three
     levels behind a fan-out to 38 flops."}
  {lane_select 0.4
    "Inside the slot engine, the slot of each lane in the next cycle (slot_base plus the
     burst length plus the lane) is decoded and ANDed with the ring valid flags, about 14
     gate levels after the slot geometry (15 %), and drives four slices. A slice reads
     its 32 slots into each lane register through an AND-OR of about eight levels."}
  {lane_bypass 0.35
    "Inside the slot engine, the beats placed for the next cycle are matched with each
     lane from their slot offsets, about nine gate levels after the slot geometry (15 %)
     and a fan-out to four slices. A slice puts the matched beat ahead of its ring read
     in about four levels."}
  {lane_beat 0.1
    "Inside the slot engine, the lane registers of the ring slices, joined into
     slot_phy_wr_beat and the checker outputs without logic."}
  {{read_expect read_expect_beat read_expect_layer write_beat_index write_beat_layer
    rd_free_valid wr_pin_count wr_war_count} 0.1
    "Registers that only the bound checkers read."}
  {{enq_write_m1 fill_write_m1} 0.2
    "Registers of the data buffer that only the bound checkers read, behind the fan-out of
     the 512-bit write port."}
  {{read_done read_pins_expect fwd_busy hold_busy} 0.85
    "Combinational outputs that only the bound checkers read, so nothing in the logic
     receives them and the driving side gets most of the period."}
  {{cmd_s1 cmd_empty_s1 chan_ok_s1 chan_refab_ok pre_ok_s1 hit_any_s1 rd_stage_s1 wr_stage_s1
    rd_class_s1 wr_class_s1 rd_odd_s1 wr_odd_s1 col_all_s1 col_group_s1 mode_write_s1
    mode_write_s0 layer_active eight_layers in_order ref_join_s0} 0.1
    "Inside the scheduler, the issue register, the stage-1 register, the registered
     readiness copies and organization, the direction register of the mode unit and the
     snapshot join flags, passed without logic or behind at most two gates."}
  {{sched_cfg page_idle hit_limit all_bank ref_all_bank} 0.1
    "Inside the scheduler, configuration fields passed to the submodules without logic."}
  {{queue_sched_ent queue_sched_due} 0.1
    "Inside the scheduler, the queue view passed to the candidacy units without logic."}
  {{bank_s0 rd_bank_s0 wr_bank_s0 qos_s0} 0.15
    "Inside the scheduler, the bank and QoS fields of the queue view, passed through the
     candidacy units to the bank policy without logic, but through the buffers of a wire
     across the unit and a fan-out to every same-bank compare."}
  {{serve_limit quiesce_s0 maint_pending_s0 entry_hold_s0} 0.15
    "Inside the scheduler, the refresh time of the active timing set and the ORed
     quiesce holds and maintenance commands, one or two gates after registers."}
  {{read_type_s0 write_type_s0 rd_read_type_s0 wr_read_type_s0 wr_write_type_s0 hit_s0
    conflict_s0 rd_hit_s0 wr_hit_s0 rd_conflict_s0 wr_conflict_s0} 0.15
    "Inside the scheduler, the candidacy units decode type and row state of each entry
     from the queue view in a few gates."}
  {{dir_valid_s0 rd_dir_valid_s0 wr_dir_valid_s0 odd_port_s0} 0.2
    "Inside the scheduler, the candidacy units decode the direction of each entry against
     the mode register and its port from the queue view in about eight levels. The bank
     policy needs about 900 ps after them."}
  {ref_live_s0 0.15
    "Inside the scheduler, the refresh requests of present layers, one gate after
     ref_sched_req."}
  {idle_expired_s0 0.3
    "Inside the scheduler, the expiry of the page timers, a compare of their registers
     gated by the idle-close time, which fans out to every bank across a die sized by
     its ports. The row unit only ANDs it into its idle close."}
  {{ref_rise_s0 fast_bank_s0} 0.2
    "Inside the scheduler, the rise of a forced refresh two gates after ref_live_s0, and
     the bank of the fast-path read selected from the address-map register or the retry
     register."}
  {{rd_head_s0 wr_head_s0 ref_close_now_s0 ref_issued_s1} 0.25
    "Inside the scheduler, the in-order heads masked against the issue register, the
     refresh close compared with its registered request, and the refresh commands
     decoded from the issue register."}
  {{act_block_s0 pre_block_s0 rd_row_cand_s0 wr_row_cand_s0 rd_col_cand_s0 wr_col_cand_s0}
    0.3
    "Inside the scheduler, the masks of stage 2 against the issue register, about ten
     levels in a unit whose die is sized by its ports, so the wires from the issue
     register's pins take a share of their own."}
  {head_found_s0 0.35
    "Inside the scheduler, the OR of the column candidates that the mask unit delivers at
     30 %, read by the row unit for the in-order row command."}
  {{fast_valid_s0 fast_block_s0} 0.4
    "Inside the scheduler, the fast-path read checked against the registered open rows
     over 128 banks, and its bank masked against the issue register in the mask unit."}
  {{ref_queued_s0 ref_due_s0} 0.4
    "Inside the scheduler, the candidacy units match each entry with the refresh target
     of its layer and sum the queued and due requests per layer in about 15 levels. The
     refresh unit builds its polite step and its serve and close decisions from the sums."}
  {{urgent_s0 rd_urgent_s0 wr_urgent_s0} 0.45
    "Inside the scheduler, the urgent flag of each entry, from its age cap or a forced
     refresh of its bank. The mode unit registers it through its direction decision in
     about 17 levels, and the bank policy ranks by it."}
  {{rd_class_s0 wr_class_s0} 0.5
    "Inside the scheduler, the priority class one gate after urgent_s0. The bank policy
     compares the classes of same-bank peers in about 19 levels."}
  {{ref_serve_s0 ref_close_next_s0 ref_block_s0} 0.55
    "Inside the scheduler, the serve and close decisions of the refresh unit, built from
     ref_due_s0 in about nine levels and looked up per entry and per bank by stage 1."}
  {{head_row_ready_s0 head_odd_s0} 0.55
    "Inside the scheduler, flags of the column grant of stage 2 for the in-order row
     command. The row unit needs about 850 ps after them to its row commands."}
  {{col_issue_s0 head_field_s0} 0.6
    "Inside the scheduler, the valid of sched_queue_pick, which the mode unit counts and
     behind which the row unit holds a channel refresh, and the registered fields selected
     by the column grant."}
  {col_ready_s0 0.6
    "Inside the scheduler, bank readiness for the current direction (45 %) ANDed with
     ref_close_next_s0 (55 %) in two gates. The candidacy units look it up per entry."}
  {{forced_cmd_s0 polite_cmd_s0 forced_chan_s0 polite_chan_s0} 0.6
    "Inside the scheduler, the refresh unit builds the next refresh step of every layer
     from the masks of stage 2 (30 %) in about 750 ps. The row unit selects it by
     priority for the row ports in about 700 ps."}
  {{ref_blocked_s0 rd_blocked_s0 wr_blocked_s0} 0.75
    "Inside the scheduler, the refresh block of each entry, looked up per bank from
     ref_block_s0 in about eleven levels. The mode unit drops blocked requests from its
     direction decision and registers it in about 500 ps."}
  {slot_ok_s0 0.65
    "Inside the scheduler, slot readiness (60 %) selected by direction in one gate. The
     candidacy units look it up per entry and deliver the column candidates at 85 %."}
  {{col_none_s0 col_need_s0 col_cand_s0 row_need_s0 ref_joined_s0 rd_policy_s0 wr_policy_s0
    hit_any_s0 row_issue_s0 col_rd_sel_s0 col_wr_sel_s0} 0.85
    "Inside the scheduler, the candidacy units, the bank policy and the row unit deliver
     the column and row candidates, the policy bits and the row commands late in the
     cycle. Stage 1 and the issue register register them behind at most a few gates. The
     mode unit counts col_none_s0, the OR of the column candidates, and clears its owed
     flags with the column grant by queue, in a few levels."}
  {{rd_alloc rd_drop rd_free_index rd_fwd rd_link rd_picked rd_src_ready rd_tag rd_war
    war_dec_index war_dec_valid wr_addr wr_alloc wr_closed wr_filled wr_first_free_index
    wr_free_valid wr_full wr_issued wr_newest wr_picked wr_poison wr_strb wr_waw
    wr_waw_index wr_waw_ready wr_written issue_index issue_read_line sched_closed
    war_link} 0.1
    "Inside the command queue, registers of the entry arrays and the glue, and fields
     of the issue register and the closed set passed without logic."}
  {{alloc_poison alloc_qos_high alloc_strb alloc_tag enq_addr enq_write_data enq_write_strb
    issue_read_valid issue_valid merge_poison merge_qos_high merge_strb} 0.15
    "Inside the command queue, fields of the address-map request or the issue register
     (10 %) behind one or two gates."}
  {{enq_write_words merge_request} 0.2
    "Inside the command queue, the word mask of an enqueued write and the merge request
     of the fill unit, a few gates after registers."}
  {{merge_grant wr_needs_fill wr_pinned} 0.25
    "Inside the command queue, the merge grant decoded from the request, and the fill and
     pin flags decoded from entry registers."}
  {{enq_write_valid rd_first_free wr_complete wr_first_free} 0.3
    "Inside the command queue, the line compares of the entry arrays against the request
     and the first free entries. The write enable of the data buffer follows the
     merge grant."}
  {{alloc_past_cap entry_line} 0.35
    "Inside the command queue, the age compare of a new request and the line of the
     entry that the fill unit serves."}
  {{pin_claim rd_line_eq wr_line_eq} 0.4
    "Inside the command queue, the read and write line compares against the request, and
     the pin claim built from the write line compare."}
  {{alloc_drop alloc_link alloc_waw_index merge_index src_done_index fill_data_m1
    fill_done_index} 0.45
    "Inside the command queue, the hazard links chosen from the line compares, and the
     fill completion and its data."}
  {{alloc_row_state alloc_supersede alloc_valid enq_write_line merge_valid war_set} 0.5
    "Inside the command queue, the allocation and merge decisions for a new request,
     taken from the line compares, the free entries and bank_all_open_row."}
  {{alloc_age alloc_war_any alloc_waw enq_write_rmw copy_request entry_hold
    issue_data_m1} 0.55
    "Inside the command queue, the age and hazard fields of a new entry, the copy request
     and hold of the fill unit, and the data buffer's read for the issued entry."}
  {{copy_grant copy_start_valid pick_fast pick_index src_done_valid entry_fill_ready
    fill_done_valid} 0.6
    "Inside the command queue, sched_queue_pick (60 %) passed to the entry arrays without
     logic, and the copy grant and fill completion after a few gates."}
  {{alloc_due pick_fill_valid pick_valid} 0.65
    "Inside the command queue, the pick decoded by direction and the due flag of a new
     request."}
  {{alloc_src_ready alloc_waw_ready fill_write_line} 0.7
    "Inside the command queue, readiness of the hazard source of a new request and the
     line that the fill unit writes."}
  {{alloc_fwd copy_start_index copy_owner portb_data_m1 portb_request} 0.75
    "Inside the command queue, the forward decision of a new read, the copy source, and
     the second port of the data buffer."}
  {{fwd_retire_index fwd_retire_valid pin_dec_index pin_dec_valid} 0.6
    "Inside the command queue, the retire and unpin steps of the forward unit selected in
     the glue, about 1,150 ps into the cycle. The entry arrays decode them into their
     entry registers in about 500 ps."}
  {portb_grant 0.6
    "Inside the command queue, the grant of the second data-buffer port, about 1,000 ps
     into the cycle. The forward unit needs about 600 ps after it."}
  {{alloc_war_count portb_read_valid fill_done_bad fwd_busy_next} 0.8
    "Inside the command queue, the hazard count of a new write, the grant of the second
     data-buffer port and the next busy flag of the forward unit."}
  {{copy_source fill_write_keep fill_write_valid fill_write_words fwd_denied
    merge_pending_next hold_busy_next poison_line poison_valid poison_words portb_line
    rd_free_valid_next retire_index retire_valid unpin_index unpin_valid wr_free_valid_next
    portb_read_line} 0.85
    "Inside the command queue, the forward unit searches the read entries over 64 entries
     and the entry arrays find their next free entry, so the driving side is deep, while
     the receiving side only registers the result or writes the data buffer."}
}

# Ports that a block receives from registers of its parent under the name of an
# interface, timed as registers (10 %) in that block. The scheduler registers the bank
# readiness before its refresh unit, which keeps the names of the bank engine's outputs.
set registered_copies {
  lmc_sched_refresh {bank_sched_pre_ok bank_sched_refpb_ok bank_sched_refab_ok}
}

# List the rules that a port name matches: clock, reset, or any number of pin and
# row rules, of which a valid port has exactly one
proc port_rules { name } {
  global clock_names reset_names pin_patterns interfaces
  if { $name in $clock_names } {
    return clock
  }
  if { $name in $reset_names } {
    return reset
  }
  set rules {}
  foreach pattern $pin_patterns {
    if { [string match $pattern $name] } {
      lappend rules pin
      break
    }
  }
  set index 0
  foreach interface $interfaces {
    foreach pattern [lindex $interface 0] {
      if { [string match $pattern $name] } {
        lappend rules $index
        break
      }
    }
    incr index
  }
  return $rules
}

# Name the ports whose rules are not exactly one, each with what it matched
proc unmatched_ports { names } {
  set problems {}
  foreach name [lsort -unique $names] {
    set rules [port_rules $name]
    if { $rules in {clock reset} || [llength $rules] == 1 } {
      continue
    }
    if { [llength $rules] == 0 } {
      lappend problems "$name (no row)"
    } else {
      set rows {}
      foreach rule $rules {
        lappend rows [expr { $rule == "pin" ? "pin" : [lindex $::interfaces $rule 0] }]
      }
      lappend problems "$name (several rows: [join $rows {, }])"
    }
  }
  return $problems
}
