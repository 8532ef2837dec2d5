# =============================================================================
# m35.eqy : qld_vnu against mutant m35, output stages proved from reset
# =============================================================================

[gold]
read_slang -D SYNTHESIS -I gold/rtl @GFLAGS@ gold/rtl/qld_pkg.sv gold/rtl/qld_vnu.sv gold/qld_vnu_env.sv --top qld_vnu_env
prep -top qld_vnu_env
flatten
async2sync

[gate]
read_slang -D SYNTHESIS -I gate/rtl @GFLAGS@ gate/rtl/qld_pkg.sv gate/rtl/qld_vnu.sv gate/qld_vnu_env.sv --top qld_vnu_env
prep -top qld_vnu_env
flatten
async2sync

# The reset, the slot metadata of the posterior and output stages, the limit
# registers, the registers loaded under post_meta_q and the payloads of the
# environment stay unmatched under every name they carry. A matched name cuts
# the partition and becomes a free input, so the output stages would lose the
# reset of the first step and the slot loaded on the same edge as limit_high_q.
[match qld_vnu_env]
gold-nomatch started_q,unit_rst_n,u_vnu.rst_ni,u_vnu.post_meta_q,u_vnu.limit_high_q,u_vnu.limit_low_q,u_vnu.v2c_clamped,u_vnu.v2c_q,u_vnu.hd_q,u_vnu.group_count_q,u_vnu.out_meta_q,u_vnu.v2c_meta_o,u_vnu.v2c_o,u_vnu.hd_wr_valid_o,u_vnu.hd_wr_data_o,u_vnu.column_end,v2c_meta,v2c,hd_wr_valid,hd_wr_data
gate-nomatch started_q,unit_rst_n,u_vnu.rst_ni,u_vnu.post_meta_q,u_vnu.limit_high_q,u_vnu.limit_low_q,u_vnu.v2c_clamped,u_vnu.v2c_q,u_vnu.hd_q,u_vnu.group_count_q,u_vnu.out_meta_q,u_vnu.v2c_meta_o,u_vnu.v2c_o,u_vnu.hd_wr_valid_o,u_vnu.hd_wr_data_o,u_vnu.column_end,v2c_meta,v2c,hd_wr_valid,hd_wr_data

[collect qld_vnu_env]
join *

# Each payload is proved together with its valid. Without the sticky valids
# the payload partition reads v2c_meta_o as a free input, and pdr finds a
# difference on an unloaded v2c_q.
[partition qld_vnu_env]
sticky v2c_meta_o,hd_wr_valid_o
name output_stages v2c_o

# The output stages hold the only register that the mutant changes and are
# proved by pdr alone. SAT induction goes first on the unchanged partitions,
# where unreset registers may start from different values in the two copies.
[strategy sat]
use sat
depth 5
noapply qld_vnu_env.output_stages

[strategy pdr]
use sby
engine abc pdr
xprop off
timeout 600
pin qld_vnu_env.output_stages
