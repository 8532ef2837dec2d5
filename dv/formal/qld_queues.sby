# =============================================================================
# qld_queues.sby : descriptor queue order and levels
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc
cover: smtbmc

[script]
read_slang -D FORMAL -I rtl -I dv/formal -G NUM_QUEUES=4 rtl/qld_pkg.sv rtl/qld_queues.sv dv/formal/qld_queues_props.sv --top qld_queues
prep -top qld_queues

[files]
rtl rtl
dv/formal dv/formal
