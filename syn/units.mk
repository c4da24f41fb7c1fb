# LAYOUT UNITS
# The block is laid out unit by unit at the layout size, because the whole
# block is far over 40,000 cells at any size. Each unit is synthesized alone
# as its own top with the parameters its build gives it, and placed and routed
# with syn/config.mk and syn/ak_dcoh.sdc. A unit that both builds instantiate
# with the same parameters is laid out once.
# Largest first, so that the units running side by side end close together.
PNR_UNITS := tracker_1h tracker_2h accel_1h line_buffer snoop_2h snoop_1h \
  filter_1h filter_2h ingress_1h ingress0_2h ingress1_2h bias mem0 mem1 amo \
  regs_1h regs_2h egress bias_split operand_buffer

PNR_MODULE_egress := ak_host_egress
PNR_MODULE_bias := ak_bias_unit
PNR_MODULE_bias_split := ak_bias_mem_split
PNR_MODULE_line_buffer := ak_line_buffer
PNR_PARAMS_line_buffer := TRACKERS=64
PNR_MODULE_operand_buffer := ak_operand_buffer
PNR_PARAMS_operand_buffer := TRACKERS=64
PNR_MODULE_amo := ak_amo_unit
PNR_MODULE_mem0 := ak_mem_channel
PNR_PARAMS_mem0 := CHANNEL=0 TRACKERS=64
PNR_MODULE_mem1 := ak_mem_channel
PNR_PARAMS_mem1 := CHANNEL=1 TRACKERS=64

# 1H
PNR_MODULE_ingress_1h := ak_host_ingress
PNR_PARAMS_ingress_1h := SOURCE=0 TWO_HOSTS=0
PNR_MODULE_accel_1h := ak_accel_port
PNR_MODULE_filter_1h := ak_snoop_filter
PNR_PARAMS_filter_1h := FILTER_SETS=512 TRACKERS=64 HOSTS=1
PNR_MODULE_snoop_1h := ak_snoop_engine
PNR_PARAMS_snoop_1h := HOSTS=1 FILTER_SETS=512
PNR_MODULE_tracker_1h := ak_tracker
PNR_PARAMS_tracker_1h := TRACKERS=64 HOSTS=1
PNR_MODULE_regs_1h := ak_regs
PNR_PARAMS_regs_1h := HOSTS=1 HAS_ACCEL=1 TRACKERS=64

# 2H
PNR_MODULE_ingress0_2h := ak_host_ingress
PNR_PARAMS_ingress0_2h := SOURCE=0 TWO_HOSTS=1
PNR_MODULE_ingress1_2h := ak_host_ingress
PNR_PARAMS_ingress1_2h := SOURCE=1 TWO_HOSTS=1
PNR_MODULE_filter_2h := ak_snoop_filter
PNR_PARAMS_filter_2h := FILTER_SETS=512 TRACKERS=64 HOSTS=2
PNR_MODULE_snoop_2h := ak_snoop_engine
PNR_PARAMS_snoop_2h := HOSTS=2 FILTER_SETS=512
PNR_MODULE_tracker_2h := ak_tracker
PNR_PARAMS_tracker_2h := TRACKERS=64 HOSTS=2
PNR_MODULE_regs_2h := ak_regs
PNR_PARAMS_regs_2h := HOSTS=2 HAS_ACCEL=0 TRACKERS=64
