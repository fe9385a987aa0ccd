rtl/bnv_pkg.sv
rtl/common/bnv_ram_1r1w.sv
rtl/common/bnv_ram_1r1w_mask.sv
rtl/common/bnv_ram_1r1w_lane.sv
rtl/common/bnv_link_list.sv
rtl/common/bnv_fifo.sv
rtl/bnv_rr_pick.sv
rtl/bnv_track_free.sv
rtl/bnv_track_abort.sv
rtl/bnv_track_dispatch.sv
rtl/bnv_track_sweep.sv
rtl/bnv_track_list.sv
rtl/bnv_track.sv
rtl/sva/bnv_sva_reset.sv
rtl/sva/bnv_track_sva.sv
rtl/sva/bnv_track_dispatch_sva.sv
dv/unit/track/tb_track.sv
