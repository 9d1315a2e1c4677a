# layout runs, one unit each, at the parameters that configuration PNR_CFG
# gives the unit; every unit module of sk_acl_top is inside one run, and the
# few registers of sk_lane and sk_tree themselves are in none

PNR_CFG := small
PNR_RUNS := csr keyline spill leaf split resq root merge ingress stats cut update ecc meter

# the value of a parameter in PNR_CFG, or in the configuration given second
pnr_value = $(patsubst $(1)=%,%,$(filter $(1)=%,$(RUN_$(or $(2),$(PNR_CFG)))))
pnr_pass = $(foreach name,$(1),$(name)=$(call pnr_value,$(name),$(2)))

# rules of one tree pipeline, as sk_pkg's tree_share gives them
pnr_tree_pow2 = $(word $(call pnr_value,TREES),1 2 4 4)
PNR_TREE_SHARE = $(shell expr $(call pnr_value,RULES) / $(pnr_tree_pow2))

# top, parameters, either the die side in um (runs with macros) or the core
# utilization in percent, and the macro halo where 2 um is too narrow
PNR_TOP_ingress := sk_ingress
PNR_PARAMS_ingress =
PNR_UTILIZATION_ingress := 40

PNR_TOP_root := sk_root
PNR_PARAMS_root = $(call pnr_pass,PROFILES TREES ROUTE_TABLES)
PNR_UTILIZATION_root := 40

# The delay line has 17,655 pins, which at 40 % filled every pin track along
# the die edge, and the router shorted two of them on M7.
PNR_TOP_keyline := sk_keyline
PNR_UTILIZATION_keyline := 30

# cut level 0 of tree 0; cut level 1 differs in its level code and depth
PNR_TOP_cut := sk_cut
PNR_PARAMS_cut = DEPTH=$(PNR_TREE_SHARE)
PNR_DIE_cut := 200

# split level 0 of tree 0; the other split levels differ in their level code
PNR_TOP_split := sk_split
PNR_PARAMS_split = DEPTH=$(shell expr $(PNR_TREE_SHARE) / 8) MEM_ID=2
PNR_DIE_split := 140

PNR_TOP_leaf := sk_leaf
PNR_PARAMS_leaf = $(call pnr_pass,LEAF_SIZE) \
	DEPTH=$(shell expr 2 \* $(PNR_TREE_SHARE) / $(call pnr_value,LEAF_SIZE))
PNR_DIE_leaf := 320

# The key line taps with the route fields gave 19,131 pins, more than the pin
# positions of a die at 40 %.
PNR_TOP_spill := sk_spill
PNR_PARAMS_spill = $(call pnr_pass,PROFILES SPILL)
PNR_UTILIZATION_spill := 30

# The meter interface and two more key line stages gave 20,434 pins, more
# than the 20,180 pin positions of a 140 um die.
PNR_TOP_merge := sk_merge
PNR_PARAMS_merge = $(call pnr_pass,TREES RULES)
PNR_DIE_merge := 150

PNR_TOP_resq := sk_resq
PNR_UTILIZATION_resq := 40

PNR_TOP_update := sk_update
PNR_PARAMS_update = $(call pnr_pass,PROFILES TREES LEAF_SIZE RULES ROUTE_TABLES)
PNR_UTILIZATION_update := 40

PNR_TOP_ecc := sk_ecc
PNR_PARAMS_ecc = $(call pnr_pass,TREES LEAF_SIZE RULES)
PNR_UTILIZATION_ecc := 40

PNR_TOP_stats := sk_stats
PNR_PARAMS_stats = $(call pnr_pass,RULES)
PNR_DIE_stats := 150
# Each register file has 210 pins on one long side, on every third M4 track.
# Where the macro placer left two pin sides facing each other, or a pin side
# facing a macro within 30 um, the router reached the pins through vias on
# the one M5 track at the pin edge and left violations there, with 2 um and
# with 6 um halos. The macros therefore stand in columns whose pin sides face
# wide bands of cells, and the halo keeps cells 6 um off the pins. Where an
# M6 supply strap crossed a pin side, the router shorted neighbouring pins on
# that M5 track, so the run's own grid leaves each pin side and its halo out
# of the M5 and M6 straps.
PNR_HALO_stats := 6 2
PNR_MACRO_PLACEMENT_stats := regfile_columns.tcl
PNR_PDN_stats := regfile_pdn.tcl

PNR_TOP_csr := sk_csr
PNR_PARAMS_csr = $(call pnr_pass,PROFILES TREES LEAF_SIZE RULES SPILL ROUTE_TABLES)
PNR_UTILIZATION_csr := 40

# the meter bank stands on the same register files as the statistics memory,
# and its columns and supply grid are those of the statistics run
PNR_TOP_meter := sk_meter
PNR_PARAMS_meter = $(call pnr_pass,RULES)
PNR_DIE_meter := $(PNR_DIE_stats)
PNR_HALO_meter := $(PNR_HALO_stats)
PNR_MACRO_PLACEMENT_meter := $(PNR_MACRO_PLACEMENT_stats)
PNR_PDN_meter := $(PNR_PDN_stats)

# Two-lane runs, at the parameters that PNR_LANES_CFG gives the unit. The
# units inside a lane are laid out as the copies of lane 1, whose image entries
# hold the two rows that sk_pkg's mnt_image_depth gives two lanes. Lane 0
# differs only in the lane that its injection marks compare with.
PNR_LANES_CFG := small_lanes2
PNR_LANES_IMAGE_DEPTH := 2
PNR_LANES_COPY = LANE=1 IMAGE_DEPTH=$(PNR_LANES_IMAGE_DEPTH)
PNR_RUNS += ingress_lanes2 root_lanes2 spill_lanes2 resq_lanes2 stats_lanes2 ecc_lanes2 \
	update_lanes2 csr_lanes2 mnt_join_lanes2 normalize cut_lanes2 split_lanes2 leaf_lanes2 \
	merge_lanes2 meter_lanes2

PNR_TOP_ingress_lanes2 := sk_ingress
PNR_PARAMS_ingress_lanes2 = $(call pnr_pass,LANES,$(PNR_LANES_CFG))
PNR_UTILIZATION_ingress_lanes2 := 40

PNR_TOP_root_lanes2 := sk_root
PNR_PARAMS_root_lanes2 = $(call pnr_pass,PROFILES TREES ROUTE_TABLES LANES,$(PNR_LANES_CFG))
PNR_UTILIZATION_root_lanes2 := 40

PNR_TOP_spill_lanes2 := sk_spill
PNR_PARAMS_spill_lanes2 = $(call pnr_pass,PROFILES SPILL LANES,$(PNR_LANES_CFG))
PNR_UTILIZATION_spill_lanes2 := 40

PNR_TOP_resq_lanes2 := sk_resq
PNR_PARAMS_resq_lanes2 = $(call pnr_pass,LANES,$(PNR_LANES_CFG))
PNR_UTILIZATION_resq_lanes2 := 40

# Each lane's register files stand in a pair of columns, eight high. At the
# default density the placer packed the read and write logic of both lanes
# within 12 um of the inner pin sides several times as densely as in the
# one-lane run, and the router left 183 violations at the pins there. The run
# therefore places at a lower density with padded cells, and its channels in
# front of the pin sides are kept clear of every cell.
PNR_TOP_stats_lanes2 := sk_stats
PNR_PARAMS_stats_lanes2 = $(call pnr_pass,RULES LANES,$(PNR_LANES_CFG))
PNR_DIE_stats_lanes2 := 300
PNR_HALO_stats_lanes2 := $(PNR_HALO_stats)
PNR_MACRO_PLACEMENT_stats_lanes2 := stats_lanes2_macros.tcl
PNR_PDN_stats_lanes2 := $(PNR_PDN_stats)
PNR_PLACE_DENSITY_stats_lanes2 := 0.3
PNR_CELL_PAD_stats_lanes2 := 2

PNR_TOP_ecc_lanes2 := sk_ecc
PNR_PARAMS_ecc_lanes2 = $(call pnr_pass,TREES LEAF_SIZE RULES LANES,$(PNR_LANES_CFG))
PNR_UTILIZATION_ecc_lanes2 := 40

PNR_TOP_update_lanes2 := sk_update
PNR_PARAMS_update_lanes2 = \
	$(call pnr_pass,PROFILES TREES LEAF_SIZE RULES ROUTE_TABLES LANES,$(PNR_LANES_CFG))
PNR_UTILIZATION_update_lanes2 := 40

PNR_TOP_csr_lanes2 := sk_csr
PNR_PARAMS_csr_lanes2 = \
	$(call pnr_pass,PROFILES TREES LEAF_SIZE RULES SPILL ROUTE_TABLES LANES,$(PNR_LANES_CFG))
PNR_UTILIZATION_csr_lanes2 := 40

PNR_TOP_mnt_join_lanes2 := sk_mnt_join
PNR_PARAMS_mnt_join_lanes2 = $(call pnr_pass,LANES,$(PNR_LANES_CFG))
PNR_UTILIZATION_mnt_join_lanes2 := 40

# normalization has no lane parameter, and each lane has one
PNR_TOP_normalize := sk_normalize
PNR_PARAMS_normalize = $(call pnr_pass,PROFILES,$(PNR_LANES_CFG))
PNR_UTILIZATION_normalize := 40

PNR_TOP_cut_lanes2 := sk_cut
PNR_PARAMS_cut_lanes2 = $(PNR_PARAMS_cut) $(PNR_LANES_COPY)
PNR_DIE_cut_lanes2 := $(PNR_DIE_cut)

PNR_TOP_split_lanes2 := sk_split
PNR_PARAMS_split_lanes2 = $(PNR_PARAMS_split) $(PNR_LANES_COPY)
PNR_DIE_split_lanes2 := $(PNR_DIE_split)

PNR_TOP_leaf_lanes2 := sk_leaf
PNR_PARAMS_leaf_lanes2 = $(PNR_PARAMS_leaf) $(PNR_LANES_COPY)
PNR_DIE_leaf_lanes2 := $(PNR_DIE_leaf)

PNR_TOP_merge_lanes2 := sk_merge
PNR_PARAMS_merge_lanes2 = $(PNR_PARAMS_merge) $(PNR_LANES_COPY)
PNR_DIE_merge_lanes2 := $(PNR_DIE_merge)

# The four meter banks stand two by two on a die twice as wide and high as
# that of the meter run, each in two pairs of columns four high and placed at
# the settings of that run.
PNR_TOP_meter_lanes2 := sk_meter
PNR_PARAMS_meter_lanes2 = $(call pnr_pass,RULES LANES,$(PNR_LANES_CFG))
PNR_DIE_meter_lanes2 := $(shell expr 2 \* $(PNR_DIE_meter))
PNR_HALO_meter_lanes2 := $(PNR_HALO_meter)
PNR_MACRO_PLACEMENT_meter_lanes2 := meter_lanes2_macros.tcl
PNR_PDN_meter_lanes2 := $(PNR_PDN_meter)
