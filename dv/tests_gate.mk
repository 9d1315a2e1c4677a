# top-level test short enough to run again on the synthesized netlist

$(eval $(call top_test,top_gate_lookup,test_gate_lookup,$(TOP_SMALL)))
