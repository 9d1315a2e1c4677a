# top-level update, spill and commit tests

UPDATE_FILES := rtl/sk_acl.f rtl/sk_macros.f dv/tb/sk_tb_top.sv
UPDATE_PYPATH := dv/model dv/tests
UPDATE_SMALL := PROFILES=4 TREES=1 LEAF_SIZE=8 RULES=2048 SPILL=16
UPDATE_FULL_SPILL := PROFILES=4 TREES=1 LEAF_SIZE=8 RULES=2048 SPILL=64
UPDATE_TWO_TREES := PROFILES=4 TREES=2 LEAF_SIZE=8 RULES=2048 SPILL=16
UPDATE_TWO_REGIONS := PROFILES=1 TREES=1 LEAF_SIZE=8 RULES=2048 SPILL=16 REGIONS=2
UPDATE_FOUR_TREES := PROFILES=4 TREES=4 LEAF_SIZE=8 RULES=32768 SPILL=16

# name, python module, parameters, seed
define update_test
$(eval $(call cocotb_test,$(1)))
$(1)_TOP := sk_tb_top
$(1)_MODULE := $(2)
$(1)_FILES := $(UPDATE_FILES)
$(1)_PYPATH := $(UPDATE_PYPATH)
$(1)_PARAMS := $(3)
$(1)_SEED := $(4)
endef

$(eval $(call update_test,top_commit_then_disarm,test_commit_then_disarm,$(UPDATE_SMALL),21))
$(eval $(call update_test,top_spill_tie,test_spill_tie,$(UPDATE_SMALL),22))
$(eval $(call update_test,top_default_action_window,test_default_action_window,$(UPDATE_SMALL),23))
$(eval $(call update_test,top_retired_region_write,test_retired_region_write,$(UPDATE_SMALL),24))
$(eval $(call update_test,top_spill_live_target,test_spill_live_target,$(UPDATE_SMALL),25))
$(eval $(call update_test,top_spill_ownership,test_spill_ownership,$(UPDATE_FULL_SPILL),26))
$(eval $(call update_test,top_bounds_refusal,test_bounds_refusal,$(UPDATE_TWO_TREES),27))
$(eval $(call update_test,top_commit_refusals,test_commit_refusals,$(UPDATE_TWO_TREES),28))
$(eval $(call update_test,top_last_free_region,test_last_free_region,$(UPDATE_TWO_REGIONS),29))
$(eval $(call update_test,top_corner_cases,test_corner_cases,$(UPDATE_TWO_TREES),30))

# the 4,096-rule rewrite runs for about four minutes
$(eval $(call update_test,top_rewrite_target,test_rewrite_target,$(UPDATE_FOUR_TREES),31))
# the largest runs take up to about 900 s when CI's coverage builds share the machine
top_rewrite_target_TIMEOUT := 1800
top_retired_region_write_TIMEOUT := 1800
