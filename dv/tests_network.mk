# top-level tests of the maintenance network: image rate, strobe faults, commits
# and bounds writes racing the network, scrub turns, injection, drain and reset

NETWORK_FILES := rtl/sk_acl.f rtl/sk_macros.f dv/tb/sk_tb_top.sv
NETWORK_PYPATH := dv/model dv/tests
NETWORK_SMALL := PROFILES=4 TREES=1 LEAF_SIZE=8 RULES=2048 SPILL=16
NETWORK_DRAIN := PROFILES=4 TREES=1 LEAF_SIZE=4 RULES=1024 SPILL=16
NETWORK_TWO_TREES := PROFILES=4 TREES=2 LEAF_SIZE=8 RULES=2048 SPILL=16

# name, python module, parameters, seed
define network_test
$(eval $(call cocotb_test,$(1)))
$(1)_TOP := sk_tb_top
$(1)_MODULE := $(2)
$(1)_FILES := $(NETWORK_FILES)
$(1)_PYPATH := $(NETWORK_PYPATH)
$(1)_PARAMS := $(3)
$(1)_SEED := $(4)
endef

$(eval $(call network_test,top_partial_strobe,test_partial_strobe,$(NETWORK_SMALL),61))
$(eval $(call network_test,top_commit_after_b,test_commit_after_b,$(NETWORK_SMALL),62))
$(eval $(call network_test,top_bounds_image_race,test_bounds_image_race,$(NETWORK_SMALL),63))
$(eval $(call network_test,top_scrub_turn,test_scrub_turn,$(NETWORK_SMALL),64))
$(eval $(call network_test,top_image_rate,test_image_rate,$(NETWORK_SMALL),65))
$(eval $(call network_test,top_inject_traffic,test_inject_traffic,$(NETWORK_TWO_TREES),66))
$(eval $(call network_test,top_network_drain,test_network_drain,$(NETWORK_DRAIN),67))
$(eval $(call network_test,top_network_reset,test_network_reset,$(NETWORK_SMALL),68))
$(eval $(call network_test,top_repair_race,test_repair_race,$(NETWORK_SMALL),69))
$(eval $(call network_test,top_commit_before_b,test_commit_before_b,$(NETWORK_SMALL),70))
