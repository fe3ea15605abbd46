rtl/common/bd_crc32_data.v
rtl/common/bd_crc32_shift.v
rtl/common/bd_crc32_beat.v
rtl/mtx/bd_mtx_in.v
rtl/mtx/bd_mtx_group.v
rtl/mtx/bd_mtx_merge.v
rtl/mtx/bd_mtx_fifo.v
rtl/mtx/bd_mtx_ts.v
rtl/mtx/bd_mtx.v
