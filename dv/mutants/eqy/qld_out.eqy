# =============================================================================
# qld_out.eqy : qld_out against its mutant, from reset, outputs qualified
# =============================================================================

[gold]
read_slang -D SYNTHESIS -I gold/rtl @GFLAGS@ gold/rtl/qld_pkg.sv gold/rtl/qld_out.sv gold/qld_out_env.sv --top qld_out_env
prep -top qld_out_env
flatten
async2sync

[gate]
read_slang -D SYNTHESIS -I gate/rtl @GFLAGS@ gate/rtl/qld_pkg.sv gate/rtl/qld_out.sv gate/qld_out_env.sv --top qld_out_env
prep -top qld_out_env
flatten
async2sync

# Only the ports of the environment are matched, so the unit is compared as a
# whole machine from the reset in the first step
[match qld_out_env]
gold-nomatch u_out.*,started_q,first_q,unit_rst_n,ctx_info,hd_rd_valid,hd_rd_tag,hd_rd_addr,tvalid,tdata,tuser,tlast,release_valid,release_ctx
gate-nomatch u_out.*,started_q,first_q,unit_rst_n,ctx_info,hd_rd_valid,hd_rd_tag,hd_rd_addr,tvalid,tdata,tuser,tlast,release_valid,release_ctx

# Each payload is proved together with its valid
[partition qld_out_env]
sticky m_axis_tvalid_o,hd_rd_valid_o,release_valid_o,out_started_o

[strategy pdr]
use sby
engine abc pdr
xprop off
