# =============================================================================
# qld_sched.eqy : qld_sched against its mutant, from reset
# =============================================================================

[gold]
read_slang -D SYNTHESIS -I gold/rtl @GFLAGS@ gold/rtl/qld_pkg.sv gold/rtl/qld_share.sv gold/rtl/qld_sched_bank.sv gold/rtl/qld_sched_stall.sv gold/rtl/qld_admit.sv gold/rtl/qld_sched.sv gold/qld_sched_env.sv --top qld_sched_env
prep -top qld_sched_env
flatten
async2sync

[gate]
read_slang -D SYNTHESIS -I gate/rtl @GFLAGS@ gate/rtl/qld_pkg.sv gate/rtl/qld_share.sv gate/rtl/qld_sched_bank.sv gate/rtl/qld_sched_stall.sv gate/rtl/qld_admit.sv gate/rtl/qld_sched.sv gate/qld_sched_env.sv --top qld_sched_env
prep -top qld_sched_env
flatten
async2sync

# Only the ports of the environment are matched, so the unit is compared as a
# whole machine from the reset in the first step
[match qld_sched_env]
gold-nomatch u_sched.*,started_q,unit_rst_n,ctx_info
gate-nomatch u_sched.*,started_q,unit_rst_n,ctx_info

# Outputs feed back into the unit, so every output is proved in one partition
[partition qld_sched_env]
sticky *

[strategy pdr]
use sby
engine abc pdr
xprop off
