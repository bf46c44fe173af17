rtl/pkg/yf_pkg.sv
rtl/common/yf_ram_pkg.sv
rtl/common/yf_sync.sv
rtl/common/yf_clk_gate.sv
rtl/common/yf_ram_sp.sv
rtl/common/yf_ram_1r1w.sv
rtl/common/yf_fifo.sv
rtl/common/yf_gap_check.sv
rtl/common/yf_delay_check.sv
rtl/host/yf_host_pkg.sv
rtl/host/yf_host_axil.sv
rtl/host/yf_host_regs.sv
rtl/host/yf_host_fetch.sv
rtl/host/yf_host_decoder.sv
rtl/host/yf_host_ev_merge.sv
rtl/host/yf_host_rec_arb.sv
rtl/host/yf_host_rec_wr.sv
rtl/host/yf_host_if.sv
rtl/cond/yf_cond_trig_pkg.sv
rtl/cond/yf_cond_rotation.sv
rtl/cond/yf_cond_notch.sv
rtl/cond/yf_sample_cond.sv
rtl/timebase/yf_timebase.sv
rtl/corr/yf_corr_pkg.sv
rtl/corr/yf_gold_gen.sv
rtl/corr/yf_code_src.sv
rtl/corr/yf_mem_code_src.sv
rtl/corr/yf_corr_dump_buf.sv
rtl/corr/yf_corr_lane_pkg.sv
rtl/corr/yf_corr_lane_acc.sv
rtl/corr/yf_corr_lane_slots.sv
rtl/corr/yf_corr_lane_snap.sv
rtl/corr/yf_corr_lane_stage4.sv
rtl/corr/yf_corr_lane.sv
rtl/corr/yf_code_mem.sv
rtl/corr/yf_dump_collect.sv
rtl/corr/yf_corr_handover.sv
rtl/corr/yf_corr_latch.sv
rtl/corr/yf_corr_array.sv
rtl/integ/yf_integ_pkg.sv
rtl/context/yf_context_pkg.sv
rtl/context/yf_context_shadow.sv
rtl/context/yf_context_store.sv
rtl/integ/yf_integ_search.sv
rtl/integ/yf_integ_prm.sv
rtl/integ/yf_integ_raw.sv
rtl/integ/yf_integ_regs.sv
rtl/integ/yf_ext_integ.sv
rtl/sched/yf_update_sched.sv
rtl/loop/yf_loop_tables_pkg.sv
rtl/loop/yf_loop_pkg.sv
rtl/loop/yf_loop_norm.sv
rtl/loop/yf_loop_cordic.sv
rtl/loop/yf_loop_div.sv
rtl/loop/yf_loop_gain.sv
rtl/loop/yf_loop_filter.sv
rtl/loop/yf_loop_cn0.sv
rtl/loop/yf_loop_false.sv
rtl/loop/yf_loop_lock.sv
rtl/loop/yf_loop_regs.sv
rtl/loop/yf_loop_disc.sv
rtl/loop/yf_loop_prm_ram.sv
rtl/loop/yf_loop_unit.sv
rtl/composer/yf_composer_pkg.sv
rtl/composer/yf_composer_record.sv
rtl/composer/yf_composer_out.sv
rtl/composer/yf_composer_mul.sv
rtl/composer/yf_composer_aid.sv
rtl/composer/yf_composer_cmd.sv
rtl/composer/yf_composer_words.sv
rtl/composer/yf_composer_regs.sv
rtl/composer/yf_composer.sv
rtl/kf/yf_kf_pkg.sv
rtl/kf/yf_kf_program_pkg.sv
rtl/kf/yf_kf_fma.sv
rtl/kf/yf_kf_div.sv
rtl/kf/yf_kf_delay.sv
rtl/kf/yf_kf_i2f.sv
rtl/kf/yf_kf_f2i.sv
rtl/kf/yf_kf_misc.sv
rtl/kf/yf_kf_regs.sv
rtl/kf/yf_kf_output.sv
rtl/kf/yf_kf_input.sv
rtl/kf/yf_kf_spaces.sv
rtl/kf/yf_kf_engine.sv
rtl/acq/yf_acq_pkg.sv
rtl/acq/yf_acq_tables_pkg.sv
rtl/acq/yf_acq_fft_pkg.sv
rtl/acq/yf_acq_twiddle_pkg.sv
rtl/acq/yf_acq_fft_delay.sv
rtl/acq/yf_acq_fft_stage.sv
rtl/acq/yf_acq_fft_twiddle.sv
rtl/acq/yf_acq_fft_fwd.sv
rtl/acq/yf_acq_fft_inv.sv
rtl/acq/yf_acq_requant.sv
rtl/acq/yf_acq_freq.sv
rtl/acq/yf_acq_capture.sv
rtl/acq/yf_acq_replica.sv
rtl/acq/yf_acq_cmd.sv
rtl/acq/yf_acq_feed.sv
rtl/acq/yf_acq_xmul.sv
rtl/acq/yf_acq_accum.sv
rtl/acq/yf_acq_peak.sv
rtl/acq/yf_acq_engine.sv
rtl/yf_top.sv
