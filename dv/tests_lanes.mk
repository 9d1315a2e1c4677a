# top-level tests of two keys per beat (LANES = 2)

LANES_FILES := rtl/sk_acl.f rtl/sk_macros.f dv/tb/sk_tb_top.sv
LANES_PYPATH := dv/model dv/tests
LANES_SMALL := PROFILES=4 TREES=1 LEAF_SIZE=8 RULES=2048 SPILL=16 LANES=2
LANES_TWO_TREES := PROFILES=4 TREES=2 LEAF_SIZE=8 RULES=2048 SPILL=16 LANES=2
LANES_TARGET := PROFILES=4 TREES=4 LEAF_SIZE=8 RULES=32768 SPILL=16 LANES=2
LANES_STATS := PROFILES=4 TREES=1 LEAF_SIZE=8 RULES=1024 SPILL=16 LANES=2
LANES_TWO_REGIONS := PROFILES=1 TREES=1 LEAF_SIZE=8 RULES=2048 SPILL=16 REGIONS=2 LANES=2
# one pipeline at 8,192 rules holds a live set and the 4,096-rule shadow tree
LANES_WIDE := PROFILES=4 TREES=1 LEAF_SIZE=8 RULES=8192 SPILL=16 LANES=2

# name, python module, parameters, seed
define lanes_test
$(eval $(call cocotb_test,$(1)))
$(1)_TOP := sk_tb_top
$(1)_MODULE := $(2)
$(1)_FILES := $(LANES_FILES)
$(1)_PYPATH := $(LANES_PYPATH)
$(1)_PARAMS := $(3)
$(1)_SEED := $(4)
endef

$(eval $(call lanes_test,top_lanes_patterns,test_lanes_patterns,$(LANES_SMALL),101))
$(eval $(call lanes_test,top_lanes_commit_point,test_lanes_commit_point,$(LANES_TWO_TREES),102))
$(eval $(call lanes_test,top_lanes_route,test_lanes_route,$(LANES_TWO_TREES),103))

# the throughput target keeps its sizes: four pipelines, 32,768 rules, a 4,096-rule rewrite
$(eval $(call lanes_test,top_lanes_full_rate,test_lanes_full_rate,$(LANES_TARGET),100))
top_lanes_full_rate_TIMEOUT := 2400

# the same target at the smallest capacity that holds the rewrite, in make test
$(eval $(call lanes_test,top_lanes_rewrite_full_rate,test_rewrite_full_rate,$(LANES_WIDE),116))
top_lanes_rewrite_full_rate_TIMEOUT := 1800

# errors in one lane's copy, statistics summed over the copies
$(eval $(call lanes_test,top_lanes_ecc,test_lanes_ecc,$(LANES_SMALL),104))
$(eval $(call lanes_test,top_lanes_stats,test_lanes_stats,$(LANES_STATS) STATS_BACKDOOR=1,105))

# design-review rows 20 to 24
$(eval $(call lanes_test,top_lanes_commit_then_write,test_lanes_commit_then_write,$(LANES_TWO_TREES),106))
$(eval $(call lanes_test,top_lanes_commit_burst,test_lanes_commit_burst,$(LANES_TWO_TREES),107))
$(eval $(call lanes_test,top_lanes_image_rate,test_lanes_image_rate,$(LANES_SMALL),108))
$(eval $(call lanes_test,top_lanes_stats_after_reset,test_lanes_stats_after_reset,$(LANES_STATS),109))

# the last free region and resets
$(eval $(call lanes_test,top_lanes_last_region_reset,test_lanes_last_region_reset,$(LANES_TWO_REGIONS),110))
$(eval $(call lanes_test,top_lanes_reset_burst,test_lanes_reset_burst,$(LANES_SMALL),111))
$(eval $(call lanes_test,top_lanes_reset_one_cycle,test_reset_one_cycle,$(LANES_SMALL),117))

