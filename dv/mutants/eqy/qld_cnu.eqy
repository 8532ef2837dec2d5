# =============================================================================
# qld_cnu.eqy : qld_cnu against its mutant, from reset
# =============================================================================

[gold]
read_slang -D SYNTHESIS -I gold/rtl @GFLAGS@ gold/rtl/qld_pkg.sv gold/rtl/qld_cnu_stage.sv gold/rtl/qld_cnu.sv gold/qld_cnu_env.sv --top qld_cnu_env
prep -top qld_cnu_env
flatten
async2sync

[gate]
read_slang -D SYNTHESIS -I gate/rtl @GFLAGS@ gate/rtl/qld_pkg.sv gate/rtl/qld_cnu_stage.sv gate/rtl/qld_cnu.sv gate/qld_cnu_env.sv --top qld_cnu_env
prep -top qld_cnu_env
flatten
async2sync

# The banks are matched register by register. The pass total registers and
# the flip delay line are compared as one machine together with the reset.
[match qld_cnu_env]
gold-nomatch started_q,unit_rst_n,first_q,acc_meta,u_cnu.rst_ni,u_cnu.acc_meta_i,u_cnu.flips_q,u_cnu.flips_valid_q
gate-nomatch started_q,unit_rst_n,first_q,acc_meta,u_cnu.rst_ni,u_cnu.acc_meta_i,u_cnu.flips_q,u_cnu.flips_valid_q

[collect qld_cnu_env]
join *

[partition qld_cnu_env]
sticky u_cnu.count_meta_q,u_cnu.sum_meta_q

# eqy tries the strategies in order and stops at the first that decides, and
# an unreset register starting from a different value in each copy makes pdr
# fail on a partition that the mutant leaves unchanged. SAT induction, in
# which unknown initial values are don't-care, therefore goes first. prove.sh
# rejects a changed partition proved that way, so a row whose mutant changes a
# partition pins pdr to it in a script of its own (dv/mutants/eqy/ID.eqy).
[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
xprop off
timeout 300
