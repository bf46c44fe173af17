rtl/pkg/yf_pkg.sv
-f rtl/common/common.f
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
