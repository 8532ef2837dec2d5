# =============================================================================
# qld_sched.sby : pass picks and bank S ownership
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 24
cover: mode cover
cover: depth 24

[engines]
smtbmc

[script]
read_slang -D FORMAL -I rtl -I dv/formal -G NUM_CTX=3 -G NUM_QUEUES=4 rtl/qld_pkg.sv rtl/qld_share_credit.sv rtl/qld_share.sv rtl/qld_sched_bank.sv rtl/qld_sched_stall.sv rtl/qld_admit.sv rtl/qld_sched.sv dv/formal/qld_sched_props.sv --top qld_sched
prep -top qld_sched
# Deficits, keys and tokens only order the candidates, so qld_share is cut to
# free outputs and every order is covered
cutpoint qld_share

[files]
rtl rtl
dv/formal dv/formal
