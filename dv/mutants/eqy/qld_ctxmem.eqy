# =============================================================================
# qld_ctxmem.eqy : qld_ctxmem against its mutant, from reset
# =============================================================================

# The RAMs are the same in both designs, so they are black boxes whose inputs
# are proved equal
[gold]
read_slang -D SYNTHESIS -I gold/rtl @GFLAGS@ gold/rtl/qld_pkg.sv gold/qld_ram_sp_box.sv gold/rtl/qld_ctxmem.sv gold/qld_ctxmem_env.sv --top qld_ctxmem_env
prep -top qld_ctxmem_env
flatten
async2sync

[gate]
read_slang -D SYNTHESIS -I gate/rtl @GFLAGS@ gate/rtl/qld_pkg.sv gate/qld_ram_sp_box.sv gate/rtl/qld_ctxmem.sv gate/qld_ctxmem_env.sv --top qld_ctxmem_env
prep -top qld_ctxmem_env
flatten
async2sync

[match qld_ctxmem_env]
gold-nomatch started_q,unit_rst_n,fill_q,save_rd_data,u_mem.save_rd_q,u_mem.save_rd_data_o,u_mem.rst_ni,u_mem.merge_word,u_mem.hd_addr
gate-nomatch started_q,unit_rst_n,fill_q,save_rd_data,u_mem.save_rd_q,u_mem.save_rd_data_o,u_mem.rst_ni,u_mem.merge_word,u_mem.hd_addr

# Every bus is proved as one partition, bit by bit would take thousands of runs
[collect qld_ctxmem_env]
join *

[strategy pdr]
use sby
engine abc pdr
xprop off
