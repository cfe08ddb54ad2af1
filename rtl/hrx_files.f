rtl/common/hrx_pkg.sv
rtl/common/hrx_sync.sv
rtl/common/hrx_reset_sync.sv
rtl/common/hrx_clock_gate.sv
rtl/common/hrx_ram_sp.sv
rtl/common/hrx_cfg_copy.sv
rtl/mon/hrx_mon_pkg.sv
rtl/csr/hrx_csr_shadow.sv
rtl/csr/hrx_csr.sv
rtl/seq/hrx_seq.sv
rtl/tiadc/hrx_tiadc.sv
rtl/ffe/hrx_ffe_slice.sv
rtl/ffe/hrx_ffe.sv
rtl/mlse/hrx_mlse_slicer.sv
rtl/mlse/hrx_mlse_dfe_cell.sv
rtl/mlse/hrx_mlse_dfe_prefix.sv
rtl/mlse/hrx_mlse_dfe_group.sv
rtl/mlse/hrx_mlse_dfe.sv
rtl/mlse/hrx_mlse_argmin.sv
rtl/mlse/hrx_mlse_bm.sv
rtl/mlse/hrx_mlse_acs.sv
rtl/mlse/hrx_mlse_step.sv
rtl/mlse/hrx_mlse_engine.sv
rtl/mlse/hrx_mlse_window.sv
rtl/mlse/hrx_mlse.sv
rtl/lvl/hrx_lvl_error.sv
rtl/lvl/hrx_lvl_sign_sum.sv
rtl/lvl/hrx_lvl_near.sv
rtl/lvl/hrx_lvl.sv
rtl/pd/hrx_pd.sv
rtl/lf/hrx_lf_fd.sv
rtl/lf/hrx_lf_ppm.sv
rtl/lf/hrx_lf.sv
rtl/adapt/hrx_adapt.sv
rtl/out/hrx_out_ts.sv
rtl/out/hrx_out.sv
rtl/mon/hrx_mon_log_table.sv
rtl/mon/hrx_mon_sum_tree.sv
rtl/mon/hrx_mon_counter.sv
rtl/mon/hrx_mon_hist.sv
rtl/mon/hrx_mon_snr.sv
rtl/mon/hrx_mon_prbs.sv
rtl/mon/hrx_mon_eye.sv
rtl/mon/hrx_mon.sv
rtl/top/hrx_top.sv
