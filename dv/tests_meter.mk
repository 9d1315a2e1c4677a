# top-level tests of the per-rule meters

METER_FILES := rtl/sk_acl.f rtl/sk_macros.f dv/tb/sk_tb_top.sv
METER_PYPATH := dv/model dv/tests
# the smallest rule capacity keeps a sweep pass at about 1,000 cycles; the
# parameter strings equal those of other runs, so Verilator builds share models
METER_ONE := PROFILES=4 TREES=1 LEAF_SIZE=8 RULES=1024 SPILL=16
METER_TWO := PROFILES=4 TREES=1 LEAF_SIZE=8 RULES=1024 SPILL=16 LANES=2

# name, python module, parameters, seed
define meter_test
$(eval $(call cocotb_test,$(1)))
$(1)_TOP := sk_tb_top
$(1)_MODULE := $(2)
$(1)_FILES := $(METER_FILES)
$(1)_PYPATH := $(METER_PYPATH)
$(1)_PARAMS := $(3)
$(1)_SEED := $(4)
endef

# forwarding, lanes and the pass test
$(eval $(call meter_test,top_meter_forwarding,test_meter_forwarding,$(METER_ONE),201))
$(eval $(call meter_test,top_meter_forwarding_lanes2,test_meter_forwarding,$(METER_TWO),202))
$(eval $(call meter_test,top_meter_pass_test,test_meter_pass_test,$(METER_ONE),203))

# host commands, applies, class changes and the sweep
$(eval $(call meter_test,top_meter_class_change,test_meter_class_change,$(METER_ONE),204))
$(eval $(call meter_test,top_meter_commands,test_meter_commands,$(METER_ONE),205))
$(eval $(call meter_test,top_meter_apply,test_meter_apply,$(METER_ONE),206))

# errors in the meter memory and in the action memory
$(eval $(call meter_test,top_meter_ecc,test_meter_ecc,$(METER_ONE),207))
$(eval $(call meter_test,top_meter_banks,test_meter_banks,$(METER_TWO),208))
$(eval $(call meter_test,top_meter_action_fail,test_meter_action_fail,$(METER_TWO),209))

# rate, accuracy and reset
$(eval $(call meter_test,top_meter_full_rate,test_meter_full_rate,$(METER_ONE),210))
$(eval $(call meter_test,top_meter_full_rate_lanes2,test_meter_full_rate,$(METER_TWO),211))
$(eval $(call meter_test,top_meter_rate,test_meter_rate,$(METER_ONE),212))
$(eval $(call meter_test,top_meter_reset,test_meter_reset,$(METER_ONE),213))
$(eval $(call meter_test,top_meter_reset_lanes2,test_meter_reset,$(METER_TWO),214))
