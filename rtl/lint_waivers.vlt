`verilator_config

// Units take the shared configuration record and the active timing set whole
// and read only their own fields
lint_off -rule UNUSEDSIGNAL -file "*/lmc_slot_engine.sv" -match "*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*/lmc_slot_engine.sv" -match "*'timing'*"
lint_off -rule UNUSEDSIGNAL -file "*/lmc_scheduler.sv" -match "*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*/lmc_scheduler.sv" -match "*'timing'*"
lint_off -rule UNUSEDSIGNAL -file "*/lmc_sched_mode.sv" -match "*'sched_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*/lmc_sched_status.sv" -match "*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*/lmc_sched_status.sv" -match "*'timing'*"
lint_off -rule UNUSEDSIGNAL -file "*/lmc_sched_mask.sv" -match "*'timing'*"

// The issued-command broadcast is taken whole; the slot path reads only the
// column command, and the column record's routing fields are not used there
lint_off -rule UNUSEDSIGNAL -file "*/lmc_slot_write.sv" -match "*'sched_all_cmd'*"
lint_off -rule UNUSEDSIGNAL -file "*/lmc_slot_read_control.sv" -match "*'sched_all_cmd'*"
lint_off -rule UNUSEDSIGNAL -file "*/lmc_slot_write.sv" -match "*'col'*"
lint_off -rule UNUSEDSIGNAL -file "*/lmc_slot_read_control.sv" -match "*'col'*"
lint_off -rule UNUSEDSIGNAL -file "*/lmc_slot_engine.sv" -match "*'col'*"
lint_off -rule UNUSEDSIGNAL -file "*/lmc_sched_page.sv" -match "*'cmd_s1'*"
lint_off -rule UNUSEDSIGNAL -file "*/lmc_sched_policy.sv" -match "*'cmd_s1'*"
lint_off -rule UNUSEDSIGNAL -file "*/lmc_sched_status.sv" -match "*'cmd_s1'*"
lint_off -rule UNUSEDSIGNAL -file "*/lmc_sched_rows.sv" -match "*'cmd_s1'*"

// In order, a row command from the head reads only its bank, row and kind
lint_off -rule UNUSEDSIGNAL -file "*/lmc_sched_rows.sv" -match "*'head_field_s0'*"

// Only port 0 carries channel-wide commands, and the fast read needs only the column part of its mask
lint_off -rule UNUSEDSIGNAL -file "*/lmc_sched_rows.sv" -match "*'row_chan_s0'*"
lint_off -rule UNUSEDSIGNAL -file "*/lmc_sched_mask.sv" -match "*'fast_mask'*"

// Slot readiness is looked up by layer, so the bank bits of the index are not used
lint_off -rule UNUSEDSIGNAL -file "*/lmc_scheduler.sv" -match "*'bank_idx'*"

// The read-queue instance of the shared candidacy block has no write entries
lint_off -rule UNUSEDSIGNAL -file "*/lmc_scheduler.sv" -match "*'rd_write_type'*"

// The lowest priority class is the pick's default, so its presence bit is not read
lint_off -rule UNUSEDSIGNAL -file "*/lmc_sched_pick.sv" -match "*'present'*"
