# top-level tests of the route lookup

ROUTE_LOOKUP_FILES := rtl/sk_acl.f rtl/sk_macros.f dv/tb/sk_tb_top.sv
ROUTE_LOOKUP_PYPATH := dv/model dv/tests
# the parameter sets of other top-level tests, so that the coverage run builds
# no model for these alone, except the smallest route capacity of the
# interface specification (four pipelines at 1,024 rules)
ROUTE_LOOKUP_ONE_TREE := PROFILES=4 TREES=1 LEAF_SIZE=8 RULES=2048 SPILL=16
ROUTE_LOOKUP_TWO_TREES := PROFILES=4 TREES=2 LEAF_SIZE=8 RULES=2048 SPILL=16
ROUTE_LOOKUP_FOUR_TREES := PROFILES=4 TREES=4 LEAF_SIZE=8 RULES=2048 SPILL=16
ROUTE_LOOKUP_SMALLEST := PROFILES=4 TREES=4 LEAF_SIZE=8 RULES=1024 SPILL=16
ROUTE_LOOKUP_DEFAULT := PROFILES=16 TREES=4 LEAF_SIZE=8 RULES=32768 SPILL=64

# name, python module, parameters, seed
define route_lookup_test
$(eval $(call cocotb_test,$(1)))
$(1)_TOP := sk_tb_top
$(1)_MODULE := $(2)
$(1)_FILES := $(ROUTE_LOOKUP_FILES)
$(1)_PYPATH := $(ROUTE_LOOKUP_PYPATH)
$(1)_PARAMS := $(3)
$(1)_SEED := $(4)
endef

$(eval $(call route_lookup_test,top_route_families,test_route_families,$(ROUTE_LOOKUP_TWO_TREES),71))
$(eval $(call route_lookup_test,top_route_shared,test_route_shared,$(ROUTE_LOOKUP_ONE_TREE),72))
$(eval $(call route_lookup_test,top_route_capacity_small,test_route_capacity,$(ROUTE_LOOKUP_SMALLEST),73))
$(eval $(call route_lookup_test,top_route_capacity_default,test_route_capacity,$(ROUTE_LOOKUP_DEFAULT),74))
$(eval $(call route_lookup_test,top_route_conflict_t4,test_route_conflict,$(ROUTE_LOOKUP_FOUR_TREES),75))
$(eval $(call route_lookup_test,top_route_backpressure,test_route_backpressure,$(ROUTE_LOOKUP_TWO_TREES),76))
# two full tables of 8,192 routes go through the image port, about 75,000 cycles
top_route_capacity_default_TIMEOUT := 1800
