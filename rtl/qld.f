+incdir+rtl
rtl/qld_pkg.sv
rtl/qld_ram_sp.sv
rtl/qld_rotator.sv
rtl/qld_queues.sv
rtl/qld_intake.sv
rtl/qld_share_credit.sv
rtl/qld_share.sv
rtl/qld_sched_bank.sv
rtl/qld_sched_stall.sv
rtl/qld_admit.sv
rtl/qld_sched.sv
rtl/qld_llrmap.sv
rtl/qld_seq.sv
rtl/qld_ctxmem.sv
rtl/qld_cnu_stage.sv
rtl/qld_cnu.sv
rtl/qld_perm.sv
rtl/qld_vnu.sv
rtl/qld_out.sv
rtl/qld_top.sv
