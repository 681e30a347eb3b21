// Command queue reference model

package tb_cmd_queue_pkg;

  import lmc_pkg::*;

  typedef logic [LMC_LINE_BITS-1:0] line_data_t;

  typedef struct packed {
    logic [LMC_WORDS-1:0] poison;
    line_data_t           data;
  } line_value_t;

  // Equal lines, ignoring the data of poisoned words
  function automatic bit line_equal(line_value_t a, line_value_t b);
    if (a.poison != b.poison) begin
      return 1'b0;
    end
    for (int word = 0; word < LMC_WORDS; word++) begin
      if (!a.poison[word] &&
          (a.data[word*LMC_WORD_BITS+:LMC_WORD_BITS] != b.data[word*LMC_WORD_BITS+:LMC_WORD_BITS])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // One write in memory order: whole words take the new poison flag,
  // partly strobed words keep a poisoned word poisoned
  function automatic line_value_t apply_write(line_value_t old_value,
                                              logic [LMC_AXI_STRB_WIDTH-1:0] strb, line_data_t data,
                                              logic [LMC_WORDS-1:0] poison);
    line_value_t result;
    result = old_value;
    for (int word = 0; word < LMC_WORDS; word++) begin
      logic [7:0] word_strb;
      word_strb = strb[word*8+:8];
      for (int byte_index = 0; byte_index < 8; byte_index++) begin
        if (word_strb[byte_index]) begin
          result.data[(word*8+byte_index)*8+:8] = data[(word*8+byte_index)*8+:8];
        end
      end
      if (word_strb == 8'hff) begin
        result.poison[word] = poison[word];
      end else if (word_strb != 8'h00) begin
        result.poison[word] = old_value.poison[word] | poison[word];
      end
    end
    return result;
  endfunction

  // History of one line: every value in memory order, and the DRAM copy
  class line_history;
    line_value_t versions     [$];
    line_value_t dram;
    int          dram_version;

    function new(line_value_t initial_value);
      versions.push_back(initial_value);
      dram         = initial_value;
      dram_version = 0;
    endfunction

    function line_value_t latest();
      return versions[versions.size()-1];
    endfunction

    function bit write_pending();
      return dram_version < (versions.size() - 1);
    endfunction

    // Apply a write line and find the memory-order value it completes
    function bit apply_dram(logic [LMC_WORDS-1:0] word_mask, logic [LMC_WORDS-1:0] poison,
                            line_data_t data);
      for (int word = 0; word < LMC_WORDS; word++) begin
        if (!word_mask[word]) begin
          dram.data[word*LMC_WORD_BITS+:LMC_WORD_BITS] = data[word*LMC_WORD_BITS+:LMC_WORD_BITS];
          dram.poison[word] = poison[word];
        end
      end
      for (int version = dram_version; version < versions.size(); version++) begin
        if (line_equal(dram, versions[version])) begin
          dram_version = version;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction
  endclass

  // A read waiting for its data
  class read_record;
    lmc_ret_tag_t   tag;
    lmc_dram_addr_t addr;
    line_value_t    expected;
    bit             drop_allowed;
    longint         sequence_number;
  endclass

  // Memory in request order, with the scrub write-back rule
  class queue_model;
    line_history    lines[int unsigned];
    read_record     reads[int unsigned];
    bit             watch_valid;
    bit             watch_dirty;
    lmc_dram_addr_t watch_addr;
    longint         sequence_count;
    int unsigned    applied_writes;
    int unsigned    dropped_write_backs;

    function int unsigned key(lmc_dram_addr_t addr);
      return int'(addr);
    endfunction

    function line_history line(lmc_dram_addr_t addr);
      if (!lines.exists(key(addr))) begin
        line_value_t initial_value;
        for (int word = 0; word < LMC_WORDS; word++) begin
          initial_value.data[word*LMC_WORD_BITS+:LMC_WORD_BITS] = {$urandom(), $urandom()};
        end
        initial_value.poison = '0;
        lines[key(addr)] = new(initial_value);
      end
      return lines[key(addr)];
    endfunction

    function int unsigned tag_key(lmc_ret_tag_t tag);
      return int'(tag);
    endfunction

    // Take one accepted request in memory order
    function void accept(lmc_req_t req);
      sequence_count++;
      case (req.kind)
        LMC_REQ_HOST_WR, LMC_REQ_COPY_WR: begin
          write_line(req.addr, req);
          if (req.mirror) begin
            lmc_dram_addr_t mirror_addr;
            mirror_addr     = req.addr;
            mirror_addr.row = req.mirror_row;
            write_line(mirror_addr, req);
          end
        end
        LMC_REQ_SCRUB_WB: begin
          if (watch_valid && !watch_dirty && (watch_addr == req.addr)) begin
            write_line(req.addr, req);
          end else begin
            dropped_write_backs++;
          end
          watch_valid = 1'b0;
        end
        default: begin
          read_record  record;
          line_history history;
          history                 = line(req.addr);
          record                  = new();
          record.tag              = req.tag;
          record.addr             = req.addr;
          record.expected         = history.latest();
          record.drop_allowed     = history.write_pending();
          record.sequence_number  = sequence_count;
          reads[tag_key(req.tag)] = record;
          if (req.kind == LMC_REQ_SCRUB_RD) begin
            watch_valid = 1'b1;
            watch_dirty = 1'b0;
            watch_addr  = req.addr;
          end
        end
      endcase
    endfunction

    function void write_line(lmc_dram_addr_t addr, lmc_req_t req);
      line_history history;
      history = line(addr);
      if (watch_valid && (watch_addr == addr) && (req.kind != LMC_REQ_SCRUB_WB)) begin
        watch_dirty = 1'b1;
      end
      if (req.strb != '0) begin
        history.versions.push_back(apply_write(history.latest(), req.strb, req.data, req.poison));
        applied_writes++;
      end
    endfunction

    // Mark a stored word uncorrectable while no request is in flight
    function void corrupt(lmc_dram_addr_t addr, int word);
      line_history history;
      line_value_t value;
      history = line(addr);
      value = history.latest();
      value.poison[word] = 1'b1;
      history.versions.push_back(value);
      history.dram         = value;
      history.dram_version = history.versions.size() - 1;
    endfunction
  endclass

endpackage
