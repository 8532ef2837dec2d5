# =============================================================================
# qld_queues.sby : descriptor queue order and levels
# =============================================================================

[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 24

[engines]
smtbmc

[script]
read_slang -D FORMAL -I rtl -I dv/formal -G NUM_QUEUES=4 rtl/qld_pkg.sv rtl/qld_queues.sv dv/formal/qld_queues_props.sv --top qld_queues
prep -top qld_queues

[files]
rtl rtl
dv/formal dv/formal
