`verilator_config
// =============================================================================
// tb_public.vlt : scheduler registers read by the harness traces
// =============================================================================

public_flat_rd -module "qld_sched" -var "pass_start_q"
public_flat_rd -module "qld_sched" -var "pass_cmd_q"
public_flat_rd -module "qld_sched" -var "hold_q"
public_flat_rd -module "qld_sched" -var "hold_tag_q"
public_flat_rd -module "qld_sched" -var "abandon_valid_i"
public_flat_rd -module "qld_share" -var "ev_issue_q"
public_flat_rd -module "qld_share" -var "ev_queue_q"
public_flat_rd -module "qld_share" -var "round_q"
public_flat_rd -module "qld_share" -var "forfeit"
public_flat_rd -module "qld_share" -var "deficit_q"
