rtl/common/bd_crc32_data.v
rtl/common/bd_crc32_shift.v
rtl/common/bd_crc32_beat.v
rtl/mtx/bd_mtx_in.v
rtl/mtx/bd_mtx_admit.v
rtl/mtx/bd_mtx_crc.v
rtl/mtx/bd_mtx_group.v
rtl/mtx/bd_mtx_head.v
rtl/mtx/bd_mtx_place.v
rtl/mtx/bd_mtx_place_low.v
rtl/mtx/bd_mtx_place_mid.v
rtl/mtx/bd_mtx_place_high.v
rtl/mtx/bd_mtx_merge.v
rtl/mtx/bd_mtx_fcs.v
rtl/mtx/bd_mtx_bank.v
rtl/mtx/bd_mtx_pick.v
rtl/mtx/bd_mtx_fifo.v
rtl/mtx/bd_mtx_ts.v
rtl/mtx/bd_mtx.v
