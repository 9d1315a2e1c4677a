# top-level tests: every test runs the harness around sk_acl_top

TOP_FILES := rtl/sk_acl.f rtl/sk_macros.f dv/tb/sk_tb_top.sv
TOP_PYPATH := dv/model dv/tests
TOP_SMALL := PROFILES=4 TREES=1 LEAF_SIZE=8 RULES=2048 SPILL=16
TOP_TWO_TREES := PROFILES=4 TREES=2 LEAF_SIZE=8 RULES=2048 SPILL=16
TOP_WIDE := PROFILES=4 TREES=1 LEAF_SIZE=8 RULES=8192 SPILL=16
# 40 regions per pipeline, so region indices above 31 exist in both trees
TOP_MANY_REGIONS := PROFILES=20 TREES=2 LEAF_SIZE=8 RULES=2048 SPILL=16

# name, python module, parameters
define top_test
$(eval $(call cocotb_test,$(1)))
$(1)_TOP := sk_tb_top
$(1)_MODULE := $(2)
$(1)_FILES := $(TOP_FILES)
$(1)_PYPATH := $(TOP_PYPATH)
$(1)_PARAMS := $(3)
endef

# lookup, updates and commits
$(eval $(call top_test,top_lookup_ipv4,test_lookup_ipv4,$(TOP_SMALL)))
$(eval $(call top_test,top_update_traffic,test_update_traffic,$(TOP_SMALL)))
$(eval $(call top_test,top_commit_point,test_commit_point,$(TOP_SMALL)))
$(eval $(call top_test,top_image_commit_race,test_image_commit_race,$(TOP_SMALL)))
$(eval $(call top_test,top_commit_pending_cycle,test_commit_pending_cycle,$(TOP_SMALL)))
$(eval $(call top_test,top_commit_pending_cycle_wide,test_commit_pending_cycle,$(TOP_MANY_REGIONS)))
$(eval $(call top_test,top_commit_then_write,test_commit_then_write,$(TOP_SMALL)))
$(eval $(call top_test,top_default_action_commit,test_default_action_commit,$(TOP_SMALL)))
$(eval $(call top_test,top_bounds_overlap,test_bounds_overlap,$(TOP_TWO_TREES)))
$(eval $(call top_test,top_multi_tree,test_multi_tree,$(TOP_TWO_TREES)))
$(eval $(call top_test,top_rewrite_full_rate,test_rewrite_full_rate,$(TOP_WIDE)))
# the largest runs take up to about 900 s when CI's coverage builds share the machine
top_rewrite_full_rate_TIMEOUT := 1800

# spill bank
$(eval $(call top_test,top_spill_live,test_spill_live,$(TOP_SMALL)))
$(eval $(call top_test,top_spill_patch,test_spill_patch,$(TOP_SMALL)))
$(eval $(call top_test,top_spill_two_profiles,test_spill_two_profiles,$(TOP_SMALL)))

# back-pressure and reset
$(eval $(call top_test,top_backpressure,test_backpressure,$(TOP_SMALL)))
$(eval $(call top_test,top_reset,test_reset,$(TOP_SMALL)))
$(eval $(call top_test,top_reset_one_cycle,test_reset_one_cycle,$(TOP_SMALL)))

# SIM_RANDOM_INIT (from the simulator include) starts a module from random state;
# without it the run is pointed at a module that does not exist, so it fails
$(eval $(call top_test,top_random_init,test_lookup_ipv4,$(TOP_SMALL)))
top_random_init_SIM_FLAGS = $(call SIM_RANDOM_INIT,sk_acl_top)
top_random_init_MODULE = $(if $(value SIM_RANDOM_INIT),test_lookup_ipv4,no_random_init_in_simulator)

# error injection and statistics
$(eval $(call top_test,top_ecc_hot_row,test_ecc_hot_row,$(TOP_SMALL)))
$(eval $(call top_test,top_stats_back_to_back,test_stats_back_to_back,$(TOP_SMALL)))

# control outputs known after reset from an unknown start
$(eval $(call top_test,top_reset_known,test_reset_known,$(TOP_SMALL)))
