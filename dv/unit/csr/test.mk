CSR_FILES := rtl/sk_pkg.sv rtl/sk_csr_pkg.sv rtl/sk_csr_counters.sv rtl/sk_csr_write.sv rtl/sk_csr_meter.sv \
	rtl/sk_csr_read.sv rtl/sk_csr.sv dv/unit/csr/sk_csr_tb.sv

define csr_test
$(eval $(call cocotb_test,csr_$(1)))
csr_$(1)_TOP := sk_csr_tb
csr_$(1)_MODULE := test_csr
csr_$(1)_FILES := $(CSR_FILES)
csr_$(1)_PARAMS := $(2)
csr_$(1)_PYPATH := dv/unit/csr
endef

$(eval $(call csr_test,default,))
$(eval $(call csr_test,small,PROFILES=1 TREES=1 LEAF_SIZE=4 RULES=1024 SPILL=16 REGIONS=2 ROUTE_TABLES=1))
$(eval $(call csr_test,wide,PROFILES=64 TREES=3 SPILL=40 REGIONS=128 ROUTE_TABLES=16))
$(eval $(call csr_test,lanes2,LANES=2))
$(eval $(call csr_test,lanes2_small,PROFILES=1 TREES=1 LEAF_SIZE=4 RULES=1024 SPILL=16 REGIONS=2 ROUTE_TABLES=1 LANES=2))
