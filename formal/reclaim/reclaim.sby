# Unbounded proof: k-induction closes at depth 2 with the harness's helper
# assertions. The cover task reaches both cover statements by step 18.
# The simulator writes the cover traces from their witnesses, which takes less time
# than reading every signal back from the solver.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: vcd_sim on
cover: depth 28

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL --top sk_reclaim_fv sk_pkg.sv sk_desc_bank.sv sk_root.sv sk_keyline.sv sk_region_table.sv sk_commit.sv sk_reclaim_fv.sv
prep -top sk_reclaim_fv

[files]
../../rtl/sk_pkg.sv
../../rtl/sk_desc_bank.sv
../../rtl/sk_root.sv
../../rtl/sk_keyline.sv
../../rtl/sk_region_table.sv
../../rtl/sk_commit.sv
sk_reclaim_fv.sv
