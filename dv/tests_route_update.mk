# top-level tests of route commits, next hops, route errors and reset

ROUTE_UPDATE_FILES := rtl/sk_acl.f rtl/sk_macros.f dv/tb/sk_tb_top.sv
ROUTE_UPDATE_PYPATH := dv/model dv/tests
ROUTE_UPDATE_SMALL := PROFILES=4 TREES=1 LEAF_SIZE=8 RULES=2048 SPILL=16
ROUTE_UPDATE_TWO_TREES := PROFILES=4 TREES=2 LEAF_SIZE=8 RULES=2048 SPILL=16
# a rule tree and the two regions of one route table fill the last pipeline
ROUTE_UPDATE_THREE_REGIONS := PROFILES=2 TREES=1 LEAF_SIZE=8 RULES=2048 SPILL=16 REGIONS=3

# name, python module, parameters, seed
define route_update_test
$(eval $(call cocotb_test,$(1)))
$(1)_TOP := sk_tb_top
$(1)_MODULE := $(2)
$(1)_FILES := $(ROUTE_UPDATE_FILES)
$(1)_PYPATH := $(ROUTE_UPDATE_PYPATH)
$(1)_PARAMS := $(3)
$(1)_SEED := $(4)
endef

$(eval $(call route_update_test,top_route_next_hop_window,test_route_next_hop_window,$(ROUTE_UPDATE_TWO_TREES),81))
$(eval $(call route_update_test,top_route_commit_refusals,test_route_commit_refusals,$(ROUTE_UPDATE_TWO_TREES),82))
$(eval $(call route_update_test,top_route_commit_order,test_route_commit_order,$(ROUTE_UPDATE_SMALL),83))
$(eval $(call route_update_test,top_route_last_region,test_route_last_region,$(ROUTE_UPDATE_THREE_REGIONS),84))
$(eval $(call route_update_test,top_route_ecc,test_route_ecc,$(ROUTE_UPDATE_SMALL),85))
$(eval $(call route_update_test,top_route_reset,test_route_reset,$(ROUTE_UPDATE_SMALL),86))
