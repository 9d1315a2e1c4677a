# top-level tests at full rule capacity, reset under scrubbing and statistics,
# and counter saturation

CAPACITY_FILES := rtl/sk_acl.f rtl/sk_macros.f dv/tb/sk_tb_top.sv
CAPACITY_PYPATH := dv/model dv/tests
# one pipeline at 8,192 rules has the memories of one pipeline of the default
# build (a share of 8,192 rules in 16,384 leaf slots), so a full share with
# mixed leaf fill and the 4,096-rule shadow tree fill it as at 32,768 rules and
# four trees. Loading a quarter of the default rule set keeps the run near three
# minutes on the simulator.
CAPACITY_FULL := PROFILES=4 TREES=1 LEAF_SIZE=8 RULES=8192 SPILL=16
# the smallest rule capacity keeps a scrub pass short
CAPACITY_SMALL := PROFILES=4 TREES=1 LEAF_SIZE=8 RULES=1024 SPILL=16

# name, python module, parameters, seed
define capacity_test
$(eval $(call cocotb_test,$(1)))
$(1)_TOP := sk_tb_top
$(1)_MODULE := $(2)
$(1)_FILES := $(CAPACITY_FILES)
$(1)_PYPATH := $(CAPACITY_PYPATH)
$(1)_PARAMS := $(3)
$(1)_SEED := $(4)
endef

$(eval $(call capacity_test,top_full_capacity,test_full_capacity,$(CAPACITY_FULL),61))
# the largest runs take up to about 900 s when CI's coverage builds share the machine
top_full_capacity_TIMEOUT := 1800
$(eval $(call capacity_test,top_reset_scrub_stats,test_reset_scrub_stats,$(CAPACITY_SMALL),62))
# the statistics RAM is preloaded behind the shadow counts of two RTL checks,
# which the harness then turns off
$(eval $(call capacity_test,top_stats_saturation,test_stats_saturation,$(CAPACITY_SMALL) STATS_BACKDOOR=1,63))
