# Bounded proofs from reset. At four rules the initialization sweep ends in cycle 5,
# so 30 cycles leave some 20 cycles of arbitrary hits and snapshots: every chain of
# updates a read cannot see (up to three) followed by a snapshot of the same rule.
# The full-width task runs 24 cycles. The two-lane task runs 30 cycles at narrow
# widths, with both lanes free to hit any rule in every cycle. The three tasks run on
# the bit-level engine, which needs less time than the SMT engine for them. The cover
# tasks show the checks are reached.
# The simulator writes the cover traces from their witnesses, which takes less time
# than reading every signal back from the solver.
[tasks]
narrow
full
cover
lanes2
lanes2_cover

[options]
narrow: mode bmc
narrow: depth 30
full: mode bmc
full: depth 24
cover: mode cover
cover: vcd_sim on
cover: depth 40
lanes2: mode bmc
lanes2: depth 30
lanes2_cover: mode cover
lanes2_cover: vcd_sim on
lanes2_cover: depth 40

[engines]
narrow: abc bmc3
full: abc bmc3
cover: smtbmc yices
lanes2: abc bmc3
lanes2_cover: smtbmc yices

[script]
narrow: read_slang -D SYNTHESIS -D FORMAL --top sk_stats_fv -G RULES=4 -G PACKET_W=3 -G BYTE_W=5 sk_pkg.sv sk_ram_macro_1r1w.sv sk_ram_mux.sv sk_ram_1r1w.sv sk_stats.sv sk_stats_fv.sv
full: read_slang -D SYNTHESIS -D FORMAL --top sk_stats_fv -G RULES=4 -G PACKET_W=32 -G BYTE_W=40 sk_pkg.sv sk_ram_macro_1r1w.sv sk_ram_mux.sv sk_ram_1r1w.sv sk_stats.sv sk_stats_fv.sv
cover: read_slang -D SYNTHESIS -D FORMAL --top sk_stats_fv -G RULES=4 -G PACKET_W=3 -G BYTE_W=5 sk_pkg.sv sk_ram_macro_1r1w.sv sk_ram_mux.sv sk_ram_1r1w.sv sk_stats.sv sk_stats_fv.sv
lanes2: read_slang -D SYNTHESIS -D FORMAL --top sk_stats_fv -G RULES=4 -G LANES=2 -G PACKET_W=3 -G BYTE_W=5 sk_pkg.sv sk_ram_macro_1r1w.sv sk_ram_mux.sv sk_ram_1r1w.sv sk_stats.sv sk_stats_fv.sv
lanes2_cover: read_slang -D SYNTHESIS -D FORMAL --top sk_stats_fv -G RULES=4 -G LANES=2 -G PACKET_W=3 -G BYTE_W=5 sk_pkg.sv sk_ram_macro_1r1w.sv sk_ram_mux.sv sk_ram_1r1w.sv sk_stats.sv sk_stats_fv.sv
prep -top sk_stats_fv

[files]
../../rtl/sk_pkg.sv
../../rtl/sk_ram_macro_1r1w.sv
../../rtl/sk_ram_mux.sv
../../rtl/sk_ram_1r1w.sv
../../rtl/sk_stats.sv
sk_stats_fv.sv
