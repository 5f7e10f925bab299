// ============================================================================
// nk_tb_dpi.svh : imports of the reference model and DRAM image
// ============================================================================
`ifndef NK_TB_DPI_SVH
`define NK_TB_DPI_SVH

// ---------------------------------------------------------------- setup
import "DPI-C" function int nk_dpi_init(input string elf, input int ordered, input int trace);
import "DPI-C" function int nk_dpi_config_load(input string elf);
import "DPI-C" function int nk_dpi_config_load_section(input string elf, input string section);
import "DPI-C" function int nk_dpi_config_offset(input int index);
import "DPI-C" function int nk_dpi_config_value(input int index);
import "DPI-C" function longint nk_dpi_entry();
import "DPI-C" function void nk_dpi_cfg_write(input int offset, input int value);
import "DPI-C" function void nk_dpi_tick();
import "DPI-C" function void nk_dpi_commit_copied();
import "DPI-C" function int nk_dpi_is_bus_error(input longint addr);
import "DPI-C" function void nk_dpi_reset(input string elf);

// ---------------------------------------------------------------- DRAM image
import "DPI-C" function void nk_dpi_dram_read(input longint addr, output int unsigned words[8]);
import "DPI-C" function void nk_dpi_dram_write(input longint addr, input int unsigned words[8],
                                               input int unsigned strobe);
import "DPI-C" function int nk_dpi_tohost_seen();
import "DPI-C" function longint nk_dpi_tohost_value();

// ---------------------------------------------------------------- events
import "DPI-C" function void nk_dpi_push_retire(input int hart, input longint pc, input int insn,
                                                input int trap, input int intr,
                                                input longint cause, input longint tval,
                                                input int rd_we, input int rd,
                                                input longint rd_data, input int rd_late);
import "DPI-C" function void nk_dpi_push_vreq(input int hart, input longint addr, input int bytes,
                                              input int write);
import "DPI-C" function void nk_dpi_push_late(input int hart, input int rd, input longint data);
import "DPI-C" function void nk_dpi_push_bank(input int tile, input int bank, input int src,
                                              input int op,
                                              input int row, input int hart, input int is_hart,
                                              input longint word_before, input int wmask,
                                              input longint word_after);
import "DPI-C" function int nk_dpi_flush(input longint cycle);
import "DPI-C" function longint nk_dpi_memory_events();

// ---------------------------------------------------------------- tile memory dump
import "DPI-C" function int nk_dpi_smem_dump_epoch();
import "DPI-C" function void nk_dpi_smem_dump_request();
import "DPI-C" function void nk_dpi_smem_design_word(input int tile, input int bank, input int row,
                                                     input longint value);
import "DPI-C" function void nk_dpi_smem_dump_done(input int tile, input int epoch);

// ---------------------------------------------------------------- final state
import "DPI-C" function int nk_dpi_dram_compare();
import "DPI-C" function int nk_dpi_smem_compare();
import "DPI-C" function longint nk_dpi_mismatches();
import "DPI-C" function longint nk_dpi_retired(input int hart);
import "DPI-C" function int nk_dpi_unperformed();


// ---------------------------------------------------------------- corner-case coverage
import "DPI-C" function longint nk_dpi_cover_vector_retired(input int hart);
import "DPI-C" function longint nk_dpi_cover_vector_cycle(input int hart);
import "DPI-C" function longint nk_dpi_cover_lrsc_races();
import "DPI-C" function longint nk_dpi_cover_indexed_resumes();

`endif
