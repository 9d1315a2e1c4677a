# top-level directed cases of the route commit protocol

ROUTE_MODEL_FILES := rtl/sk_acl.f rtl/sk_macros.f dv/tb/sk_tb_top.sv
ROUTE_MODEL_PYPATH := dv/model dv/tests
ROUTE_MODEL_TWO_TREES := PROFILES=4 TREES=2 LEAF_SIZE=8 RULES=2048 SPILL=16

# name, python module, parameters, seed
define route_model_test
$(eval $(call cocotb_test,$(1)))
$(1)_TOP := sk_tb_top
$(1)_MODULE := $(2)
$(1)_FILES := $(ROUTE_MODEL_FILES)
$(1)_PYPATH := $(ROUTE_MODEL_PYPATH)
$(1)_PARAMS := $(3)
$(1)_SEED := $(4)
endef

$(eval $(call route_model_test,top_route_model_cases,test_route_model_cases,$(ROUTE_MODEL_TWO_TREES),90))
