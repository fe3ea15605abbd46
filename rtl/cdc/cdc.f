rtl/cdc/bd_cdc_ptr.v
rtl/cdc/bd_cdc_link.v
rtl/cdc/bd_cdc_data.v
rtl/cdc/bd_cdc_msg.v
rtl/cdc/bd_cdc_rxcnt.v
rtl/cdc/bd_cdc_cfg.v
rtl/cdc/bd_cdc.v
