# Bus unit tests: AHB-Lite manager, APB subordinate with the register fabric

TESTS += ahb_random ahb_pipeline ahb_timeout ahb_reset ahb_core_reset ahb_upset apb_random apb_order \
  apb_reset apb_upset apb_order_upset

test-ahb_random:
	$(call sim_run,dv/bus/tb_ahb_mgr.f,tb_ahb_mgr,1,+test=random,$(BUILD_DIR)/bus/ahb_random)

test-ahb_pipeline:
	$(call sim_run,dv/bus/tb_ahb_mgr.f,tb_ahb_mgr,1,+test=pipeline,$(BUILD_DIR)/bus/ahb_pipeline)

test-ahb_timeout:
	$(call sim_run,dv/bus/tb_ahb_mgr.f,tb_ahb_mgr,1,+test=timeout,$(BUILD_DIR)/bus/ahb_timeout)

test-ahb_reset:
	$(call sim_run,dv/bus/tb_ahb_mgr.f,tb_ahb_mgr,1,+test=reset,$(BUILD_DIR)/bus/ahb_reset)

test-ahb_upset:
	$(call sim_run,dv/bus/tb_ahb_mgr.f,tb_ahb_mgr,1,+test=upset,$(BUILD_DIR)/bus/ahb_upset)

test-apb_random:
	$(call sim_run,dv/bus/tb_apb_regbus.f,tb_apb_regbus,1,+test=random,$(BUILD_DIR)/bus/apb_random)

test-apb_order:
	$(call sim_run,dv/bus/tb_apb_regbus.f,tb_apb_regbus,1,+test=order,$(BUILD_DIR)/bus/apb_order)

test-apb_reset:
	$(call sim_run,dv/bus/tb_apb_regbus.f,tb_apb_regbus,1,+test=reset,$(BUILD_DIR)/bus/apb_reset)

test-apb_upset:
	$(call sim_run,dv/bus/tb_apb_regbus.f,tb_apb_regbus,1,+test=upset,$(BUILD_DIR)/bus/apb_upset)

test-apb_order_upset:
	$(call sim_run,dv/bus/tb_apb_regbus.f,tb_apb_regbus,1,+test=order_upset,$(BUILD_DIR)/bus/apb_order_upset)

test-ahb_core_reset:
	$(call sim_run,dv/bus/tb_ahb_mgr.f,tb_ahb_mgr,1,+test=core_reset,$(BUILD_DIR)/bus/ahb_core_reset)
