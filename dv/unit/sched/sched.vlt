// =============================================================================
// sched.vlt : lint waivers of the qld_sched unit build
// =============================================================================

`verilator_config

// qld_share reads only the fair-share fields of the schedule settings. At the
// top level the load timeout goes to qld_llrmap and the stall limit to qld_sched.
lint_off -rule UNUSEDSIGNAL -file "*/qld_share.sv" -match "*sched_cfg_i*"
