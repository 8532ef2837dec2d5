# =============================================================================
# qld_admit.eqy : qld_admit against its mutant, from reset
# =============================================================================

[gold]
read_slang -D SYNTHESIS -I gold/rtl @GFLAGS@ gold/rtl/qld_pkg.sv gold/rtl/qld_admit.sv gold/qld_admit_env.sv --top qld_admit_env
prep -top qld_admit_env
flatten
async2sync

[gate]
read_slang -D SYNTHESIS -I gate/rtl @GFLAGS@ gate/rtl/qld_pkg.sv gate/rtl/qld_admit.sv gate/qld_admit_env.sv --top qld_admit_env
prep -top qld_admit_env
flatten
async2sync

# Only the ports of the environment are matched, so the unit is compared as a
# whole machine from the reset in the first step
[match qld_admit_env]
gold-nomatch u_admit.*,started_q,unit_rst_n
gate-nomatch u_admit.*,started_q,unit_rst_n

# Every output in one partition
[partition qld_admit_env]
sticky *
name admission admission_o

[strategy pdr]
use sby
engine abc pdr
xprop off
