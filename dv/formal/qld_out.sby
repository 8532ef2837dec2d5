# =============================================================================
# qld_out.sby : status records, one per job and in order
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
read_slang -D FORMAL -I rtl -I dv/formal -G Z=16 -G NUM_CTX=3 -G NUM_QUEUES=4 rtl/qld_pkg.sv rtl/qld_out.sv dv/formal/qld_out_props.sv --top qld_out
prep -top qld_out

[files]
rtl rtl
dv/formal dv/formal
