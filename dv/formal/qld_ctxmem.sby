# =============================================================================
# qld_ctxmem.sby : context memory isolation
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
read_slang -D FORMAL -I rtl -I dv/formal -G Z=16 -G MSG_W=5 -G MAX_ROWS=8 -G INDEX=1 rtl/qld_pkg.sv dv/formal/qld_ram_sp_free.sv rtl/qld_ctxmem.sv dv/formal/qld_ctxmem_props.sv --top qld_ctxmem
prep -top qld_ctxmem

[files]
rtl rtl
dv/formal dv/formal
