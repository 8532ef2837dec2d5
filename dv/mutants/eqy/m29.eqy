# =============================================================================
# m29.eqy : qld_cnu against mutant m29, pass totals proved from reset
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

# The reset and the accumulate valid stay unmatched under their names inside
# qld_cnu_stage as well. A matched name cuts the partition and becomes a free
# input, so the pass totals would lose the reset of the first step and the
# empty accumulate stage after every reset.
[match qld_cnu_env]
gold-nomatch started_q,unit_rst_n,first_q,acc_meta,u_cnu.rst_ni,u_cnu.acc_meta_i,u_cnu.u_stage.rst_ni,u_cnu.u_stage.acc_valid_i,u_cnu.flips_q,u_cnu.flips_valid_q
gate-nomatch started_q,unit_rst_n,first_q,acc_meta,u_cnu.rst_ni,u_cnu.acc_meta_i,u_cnu.u_stage.rst_ni,u_cnu.u_stage.acc_valid_i,u_cnu.flips_q,u_cnu.flips_valid_q

[collect qld_cnu_env]
join *

[partition qld_cnu_env]
sticky u_cnu.count_meta_q,u_cnu.sum_meta_q
name pass_totals u_cnu.pass_result_q

# The pass totals hold the only register that the mutant changes and are
# proved by pdr alone. SAT induction goes first on the unchanged partitions,
# where unreset registers may start from different values in the two copies.
[strategy sat]
use sat
depth 5
noapply qld_cnu_env.pass_totals

[strategy pdr]
use sby
engine abc pdr
xprop off
timeout 600
pin qld_cnu_env.pass_totals
