rtl/common/bd_crc32_data.v
rtl/common/bd_crc32_shift.v
rtl/common/bd_crc32_beat.v
rtl/mrx/bd_mrx_hold.v
rtl/mrx/bd_mrx_delin_word.v
rtl/mrx/bd_mrx_delin_verdict.v
rtl/mrx/bd_mrx_delin.v
rtl/mrx/bd_mrx_fifo_ctrl.v
rtl/mrx/bd_mrx_fifo_data.v
rtl/mrx/bd_mrx_fifo.v
rtl/mrx/bd_mrx_ts.v
rtl/mrx/bd_mrx_out.v
rtl/mrx/bd_mrx.v
