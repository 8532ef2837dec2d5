# =============================================================================
# qld_share.sby : credit conservation, deficit limits and token bucket
# =============================================================================

[tasks]
prove
bmc
totals
cover

[options]
prove: mode prove
prove: depth 2
totals: mode bmc
totals: depth 7
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 24

[engines]
smtbmc

[script]
~totals: read_slang -D FORMAL -I rtl -I dv/formal -G NUM_CTX=3 -G NUM_QUEUES=4 rtl/qld_pkg.sv rtl/qld_share_credit.sv rtl/qld_share.sv dv/formal/qld_share_credit_props.sv dv/formal/qld_share_props.sv --top qld_share
totals: read_slang -D FORMAL -D QLD_FIXED_CREDIT -I rtl -I dv/formal -G NUM_CTX=3 -G NUM_QUEUES=4 rtl/qld_pkg.sv rtl/qld_share_credit.sv rtl/qld_share.sv dv/formal/qld_share_credit_props.sv dv/formal/qld_share_props.sv --top qld_share
prep -top qld_share
# Round credits, the round span, admission keys and pick order come from
# multipliers and comparators that no property depends on. They are cut to
# free values, so every value is covered. The totals run keeps the credits
# and cuts only the span, so rounds come within its depth.
~totals: cutpoint qld_share/w:credit_q
cutpoint qld_share/w:u_credit.span_q qld_share/w:per_weight_q qld_share/w:recip_q qld_share/w:adm_key_q qld_share/w:div_deficit_q qld_share/w:div_recip_q qld_share/w:key_q qld_share/w:ctx_prio_q qld_share/w:ctx_ahead_q qld_share/w:queue_ahead_q qld_share/w:ctx_owed_q
# The carry-save totals defeat induction, so they are checked bounded in a
# task of their own
prove: chformal -assert -remove qld_share/*.p_granted_total qld_share/*.p_forfeited_total qld_share/*.p_forgiven_total qld_share/*.p_credit_conserved qld_share/*.p_snapshot_conserved
bmc: chformal -assert -remove qld_share/*.p_granted_total qld_share/*.p_forfeited_total qld_share/*.p_forgiven_total qld_share/*.p_credit_conserved qld_share/*.p_snapshot_conserved
totals: chformal -assert -remove qld_share/*.p_deficit_range qld_share/*.p_queue_accounted qld_share/*.p_settled_one_way qld_share/*.p_credit_limit qld_share/*.p_debt_limit qld_share/*.p_every_slot_charged qld_share/*.p_charge_queue qld_share/*.p_bucket_cap qld_share/*.p_bucket_level

[files]
rtl rtl
dv/formal dv/formal
