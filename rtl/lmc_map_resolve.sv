// Block address to DRAM address with sparing lookup

module lmc_map_resolve
  import lmc_pkg::*;
#(
  parameter int unsigned SPARE_ENTRIES = LMC_SPARE_ENTRIES
) (
  input  lmc_boot_cfg_t                      boot_cfg,
  // The capacity field belongs to the host port check
  /* verilator lint_off UNUSEDSIGNAL */
  input  lmc_map_cfg_t                       map_cfg,
  /* verilator lint_on UNUSEDSIGNAL */
  input  lmc_spare_ent_t [SPARE_ENTRIES-1:0] spare_entries,
  input  logic [LMC_BLOCK_W-1:0]             block,
  input  logic                               use_dram_addr,
  input  lmc_dram_addr_t                     dram_addr,
  output lmc_dram_addr_t                     resolved_addr
);

  // Pad the block so that every select code indexes a bit, zero past the block
  localparam int unsigned SELECT_SPAN = 1 << LMC_BLOCK_SEL_W;

  logic [SELECT_SPAN-1:0] block_padded;

  assign block_padded = {{(SELECT_SPAN - LMC_BLOCK_W){1'b0}}, block};

  lmc_dram_addr_t mapped_addr;
  logic [LMC_LAYER_W-1:0] layer_keep;

  // Keep only the layer bits the boot configuration uses
  always_comb begin
    for (int unsigned index = 0; index < LMC_LAYER_W; index++) begin
      layer_keep[index] = !boot_cfg.merged && (index < 32'(boot_cfg.layers_log2));
    end
  end

  // Map every destination bit
  always_comb begin
    for (int unsigned index = 0; index < LMC_LAYER_W; index++) begin
      mapped_addr.layer[index] = layer_keep[index]
                                 && block_padded[map_cfg.layer_sel[index]];
    end
    for (int unsigned index = 0; index < LMC_BG_W; index++) begin
      mapped_addr.bank_group[index] = block_padded[map_cfg.bank_group_sel[index]];
    end
    for (int unsigned index = 0; index < LMC_BA_W; index++) begin
      mapped_addr.bank[index] = block_padded[map_cfg.bank_sel[index]];
    end
    for (int unsigned index = 0; index < LMC_ROW_W; index++) begin
      mapped_addr.row[index] = block_padded[map_cfg.row_sel[index]];
    end
    for (int unsigned index = 0; index < LMC_COL_W; index++) begin
      mapped_addr.col[index] = block_padded[map_cfg.col_sel[index]];
    end
  end

  logic [SPARE_ENTRIES-1:0] entry_match;
  logic [SPARE_ENTRIES-1:0] entry_first;
  logic [LMC_ROW_W-1:0]     spare_row;

  // Compare with every valid sparing entry
  always_comb begin
    for (int unsigned entry = 0; entry < SPARE_ENTRIES; entry++) begin
      entry_match[entry] = spare_entries[entry].valid
                           && (spare_entries[entry].layer == mapped_addr.layer)
                           && (spare_entries[entry].bank == {mapped_addr.bank_group,
                                                             mapped_addr.bank})
                           && (spare_entries[entry].row == mapped_addr.row);
    end
  end

  // Let the lowest matching entry win if software wrote duplicates
  assign entry_first = entry_match & (~entry_match + SPARE_ENTRIES'(1));

  always_comb begin
    spare_row = '0;
    for (int unsigned entry = 0; entry < SPARE_ENTRIES; entry++) begin
      spare_row |= {LMC_ROW_W{entry_first[entry]}} & spare_entries[entry].spare_row;
    end
  end

  // Replace the row, or pass a physical address through untouched
  always_comb begin
    if (use_dram_addr) begin
      resolved_addr = dram_addr;
    end else begin
      resolved_addr = mapped_addr;
      if (|entry_match) begin
        resolved_addr.row = spare_row;
      end
    end
  end

endmodule
