dv/cover/hv_regs_cover.sv
dv/cover/hv_sched_cover.sv
dv/cover/hv_mem_cover.sv
dv/cover/hv_bsfe_cover.sv
dv/cover/hv_picmgr_cover.sv
dv/cover/hv_mbsyn_cover.sv
dv/cover/hv_cavlc_cover.sv
dv/cover/hv_mvp_cover.sv
dv/cover/hv_estage_cover.sv
dv/cover/hv_iqit_cover.sv
dv/cover/hv_mc_cover.sv
dv/cover/hv_dbf_cover.sv
