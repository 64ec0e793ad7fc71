[gold]
read_slang -DSYNTHESIS -G BEFORE=1 rtl/rvm_pkg.sv rtl/rvm_sram_pkg.sv rtl/rvm_sram_fault.sv rtl/rvm_sram_1r1w_array.sv rtl/rvm_sram_1r1w.sv rtl/rvm_fifo.sv rtl/rvm_l2_line_buffer.sv dv/formal/rvm_l2_mshr_before.sv dv/formal/rvm_l2_mshr_equiv.sv --top rvm_l2_mshr_equiv
prep -top rvm_l2_mshr_equiv -flatten
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS -G BEFORE=0 rtl/rvm_pkg.sv rtl/rvm_sram_pkg.sv rtl/rvm_sram_fault.sv rtl/rvm_sram_1r1w_array.sv rtl/rvm_sram_1r1w.sv rtl/rvm_fifo.sv rtl/rvm_l2_line_buffer.sv rtl/rvm_l2_mshr_table.sv rtl/rvm_l2_mshr_written.sv rtl/rvm_l2_mshr_fill.sv rtl/rvm_l2_mshr.sv dv/formal/rvm_l2_mshr_equiv.sv --top rvm_l2_mshr_equiv
prep -top rvm_l2_mshr_equiv -flatten
memory_map
opt_clean

# Only registers are paired, each with the register of its name in the unit that now holds it,
# and the ports by the last line. eqy cuts a net that has two paired names into two free inputs.
[match *]
nodefault
final-gold-match /g_before\.u_mshr\.(valid|installed|closed|owned|install|sys|line|set|way|need|requested|arrived|failed|poison|waiters|readers|late_valid|late_index|late_need|late_waiter|late_sectors|reserved_set|issue_after|kept_count|kept_index|waiter_write|waiter_write_addr|waiter_write_data)/ g_split.u_mshr.u_table.\1
final-gold-match /g_before\.u_mshr\.(written|written_valid|written_alloc|written_index|written_forward|written_forward_mask|written_write|written_sector|written_mask)/ g_split.u_mshr.u_written.\1
final-gold-match /g_before\.u_mshr\.(gen_fill\[\d\]\.u_fill\.(memory\[\d+\]|g_model\.stored)|u_waiters\.(memory\[\d+\]|g_model\.stored)|u_records\.(storage\[\d+\]|fill|read_ptr|write_ptr)|pick_valid|pick_index|pick_age|pick_rotate|pick_missing|stage_state|stage_index|stage_slot|stage_reading|stage_waited|stage_line|stage_set|stage_way|stage_sys|stage_install|install_issued|install_slot|install_pass_done|install_pass_retry|staged_sectors|staged_dirty|staged_failed_bytes|line_data|bad_sectors|walk_valid|walk_index|walk_slot|walk_fetched|fetch_pending|head_sent)/ g_split.u_mshr.u_fill.\1
final-gold-match /g_before\.u_mshr\.(u_merge\.(g_sector\[\d\]\.u_ram\.(memory\[\d+\]|g_model\.stored)|last_data|last_index|last_valid|merge_read_data|merge_read_index|merge_read_mask|merge_read_sector|merge_reading|merge_write_index|merge_write_mask|merge_write_new|merge_write_sector|merge_write_valid|read_pending_index))/ g_split.u_mshr.\1
gold-match *

# one partition per register or port, not per bit
[partition *]
merge * \1

[strategy smt]
use sby
depth 2
engine smtbmc yices
timeout 120

# yices did not finish the staged line slots in 120 s
[strategy wide]
use sby
pin rvm_l2_mshr_equiv.g_before.u_mshr.line_data
depth 2
engine smtbmc bitwuzla
timeout 300
