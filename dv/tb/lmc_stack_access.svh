// Stack model access class

// Define a class that gives the tests access to one stack model instance. The
// line-write log converts between core cycles and the model's own count, which
// stops in reset, so the module that uses it must have core_cycle.
`ifndef LMC_STACK_ACCESS_SVH
`define LMC_STACK_ACCESS_SVH

`define LMC_STACK_ACCESS(NAME, STACK) \
  class NAME extends lmc_stack_handle; \
    virtual function void configure(input int unsigned layers, input bit merged); \
      STACK.configure(layers, merged); \
    endfunction \
    virtual function void load_timing(input int unsigned set, input lmc_timing_t timing); \
      STACK.load_timing(set, timing); \
    endfunction \
    virtual function void select_set(input int unsigned set); \
      STACK.select_set(set); \
    endfunction \
    virtual function void expect_switch(input int unsigned set); \
      STACK.expect_switch(set); \
    endfunction \
    virtual function int unsigned active_set(); \
      return STACK.active_set(); \
    endfunction \
    virtual function void set_refresh(input bit enable, input bit all_bank); \
      STACK.set_refresh(enable, all_bank); \
    endfunction \
    virtual function void set_refresh_check(input bit enable); \
      STACK.set_refresh_check(enable); \
    endfunction \
    virtual function void set_temp_rate(input logic [1:0] rate); \
      STACK.set_temp_rate(rate); \
    endfunction \
    virtual function void flip_bits(input int unsigned layer, input int unsigned bank, input int unsigned row, \
                                    input int unsigned col, input int unsigned beat, input logic [143:0] mask); \
      STACK.flip_bits(layer, bank, row, col, beat, mask); \
    endfunction \
    virtual function logic [143:0] peek(input int unsigned layer, input int unsigned bank, input int unsigned row, \
                                        input int unsigned col, input int unsigned beat); \
      return STACK.peek(layer, bank, row, col, beat); \
    endfunction \
    virtual function void inject_spurious_valid(input int unsigned cycle_offset, input int unsigned lane); \
      STACK.inject_spurious_valid(cycle_offset, lane); \
    endfunction \
    virtual function void drop_beat(input int unsigned beat); \
      STACK.drop_beat(beat); \
    endfunction \
    virtual function int unsigned violations(); \
      return STACK.violations(); \
    endfunction \
    virtual function void line_writes(input int unsigned layer, input int unsigned bank, input int unsigned row, \
                                      input int unsigned col, input longint since, output logic [7:0] words [$], \
                                      output longint cycles [$]); \
      longint offset; \
      offset = longint'(core_cycle) - STACK.cyc; \
      STACK.line_writes(layer, bank, row, col, since - offset, words, cycles); \
      foreach (cycles[index]) cycles[index] += offset; \
    endfunction \
    virtual function void mark_stats(); \
      STACK.mark_stats(); \
    endfunction \
    virtual function real slot_use(input int layer); \
      return STACK.slot_use(layer); \
    endfunction \
    virtual function longint data_slots(input int unsigned layer); \
      return STACK.data_slots(layer); \
    endfunction \
    virtual function longint command_count(input lmc_row_op_e op); \
      return STACK.command_count(op); \
    endfunction \
    virtual function int refresh_debt(input int unsigned layer); \
      return STACK.refresh_debt(layer); \
    endfunction \
    virtual function int unsigned refresh_timer(input int unsigned layer); \
      return STACK.refresh_timer(layer); \
    endfunction \
    virtual function int unsigned refresh_interval(input int unsigned layer); \
      return STACK.refresh_interval(layer); \
    endfunction \
    virtual function int unsigned refresh_pointer(input int unsigned layer); \
      return STACK.refresh_pointer(layer); \
    endfunction \
    virtual function void change_refresh(input bit enable, input bit all_bank); \
      STACK.change_refresh(enable, all_bank); \
    endfunction \
    virtual function void request_retrain(); \
      STACK.request_retrain(); \
    endfunction \
    virtual function longint retrain_count_granted(); \
      return STACK.retrain_count_granted(); \
    endfunction \
    virtual function bit retrain_acknowledged(); \
      return STACK.retrain_acknowledged(); \
    endfunction \
    virtual function void summary(); \
      STACK.summary(); \
    endfunction \
  endclass

`endif
