// Register access for the tests

class bd_top_regs;
  bd_top_apb apb;

  function new(bd_top_apb apb);
    this.apb = apb;
  endfunction

  task lane_cfg(input int period_log2, input int lock_good = 2, input int lock_bad = 4);
    apb.write(BD_REG_LANE_CFG, 32'(period_log2) << BD_LANE_CFG_MK_PERIOD_LOG2_LSB
              | 32'(lock_good) << BD_LANE_CFG_LOCK_GOOD_LSB | 32'(lock_bad) << BD_LANE_CFG_LOCK_BAD_LSB);
  endtask

  // Set one CTRL bit by read-modify-write
  task ctrl_bit(input int lsb, input bit value);
    logic [31:0] data;
    apb.read(BD_REG_CTRL, data);
    data[lsb] = value;
    apb.write(BD_REG_CTRL, data);
  endtask

  task lane_status(output bit [7:0] lock, output bit align, output bit skew_err, output int skew,
                   output bit [7:0] prbs_lock);
    logic [31:0] data;
    apb.read(BD_REG_LANE_STATUS, data);
    lock = data[BD_LANE_STATUS_LOCK_LSB+:8];
    prbs_lock = data[BD_LANE_STATUS_PRBS_LOCK_LSB+:8];
    align = data[BD_LANE_STATUS_ALIGN_LSB];
    skew_err = data[BD_LANE_STATUS_SKEW_ERR_LSB];
    skew = int'(data[BD_LANE_STATUS_SKEW_LSB+:BD_LANE_STATUS_SKEW_W]);
  endtask

  task link_status(output bit local_fault, output bit remote_fault, output bit deg_alarm, output bit cdc_err);
    logic [31:0] data;
    apb.read(BD_REG_LINK_STATUS, data);
    local_fault = data[BD_LINK_STATUS_LOCAL_FAULT_LSB];
    remote_fault = data[BD_LINK_STATUS_REMOTE_FAULT_LSB];
    deg_alarm = data[BD_LINK_STATUS_DEG_ALARM_LSB];
    cdc_err = data[BD_LINK_STATUS_CDC_ERR_LSB];
  endtask

  task lane_map(output bit [23:0] map);
    logic [31:0] data;
    apb.read(BD_REG_LANE_MAP, data);
    map = data[23:0];
  endtask

  task rx_count(input int index, output longint value);
    logic [31:0] data;
    apb.read(12'(BD_REG_RX_CNT + BD_REG_RX_CNT_STRIDE * index), data);
    value = longint'(data);
  endtask

  task irq_status(output logic [31:0] data);
    apb.read(BD_REG_IRQ_STATUS, data);
  endtask

  task irq_clear(input logic [31:0] data);
    apb.write(BD_REG_IRQ_STATUS, data);
  endtask

  task injection(input bit enable, input int count, input int mode, input int lane, input int period,
                 input int seed = 16'hACE1);
    apb.write(BD_REG_INJ_PERIOD, 32'(period));
    apb.write(BD_REG_INJ_SEED, 32'(seed));
    apb.write(BD_REG_INJ_CTRL, 32'(enable) << BD_INJ_CTRL_EN_LSB | 32'(count) << BD_INJ_CTRL_COUNT_LSB
              | 32'(mode) << BD_INJ_CTRL_MODE_LSB | 32'(lane) << BD_INJ_CTRL_LANE_LSB);
  endtask
endclass
