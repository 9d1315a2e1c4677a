# Bounded proofs from reset, with all profiles at their reset value of zero. At 4 rules
# the first key reaches the result stage in step 11, so 22 steps with one lane leave
# 11 cycles of results and 18 steps with two lanes leave 7. The deep and apply tasks
# run outside CI. The codec tasks prove the lemma that the codec model rests on.
# The simulator writes the cover traces from their witnesses, which takes less time
# than reading every signal back from the solver.
[tasks]
lanes1 proof
lanes2 proof
deep2 proof
apply1 proof
apply2 proof
cover1 cover
cover2 cover
cover_apply1 cover
codec68 codec
codec69 codec

[options]
proof: mode bmc
lanes1: depth 22
lanes2: depth 18
deep2: depth 20
apply1: depth 50
apply2: depth 48
apply1: skip 37
apply2: skip 37
cover: mode cover
cover: vcd_sim on
cover: depth 24
cover_apply1: depth 50
codec: mode bmc
codec: depth 1

[engines]
proof: smtbmc bitwuzla
codec: smtbmc bitwuzla
cover: smtbmc yices

[script]
lanes1: read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL --top sk_meter_fv -G RULES=4 -G LANES=1 -G APPLY=0 -G FRAME_BITS=1 -G FINISH_BITS=1 sk_pkg.sv sk_secded_model.sv sk_ram_macro_1r1w.sv sk_ram_mux.sv sk_ram_1r1w.sv sk_meter_profiles.sv sk_meter_mem.sv sk_meter_loop.sv sk_meter_issue.sv sk_meter.sv sk_meter_order.sv sk_meter_fv.sv
cover1: read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL --top sk_meter_fv -G RULES=4 -G LANES=1 -G APPLY=0 -G FRAME_BITS=1 -G FINISH_BITS=1 sk_pkg.sv sk_secded_model.sv sk_ram_macro_1r1w.sv sk_ram_mux.sv sk_ram_1r1w.sv sk_meter_profiles.sv sk_meter_mem.sv sk_meter_loop.sv sk_meter_issue.sv sk_meter.sv sk_meter_order.sv sk_meter_fv.sv
lanes2: read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL --top sk_meter_fv -G RULES=4 -G LANES=2 -G APPLY=0 -G FRAME_BITS=1 -G FINISH_BITS=1 sk_pkg.sv sk_secded_model.sv sk_ram_macro_1r1w.sv sk_ram_mux.sv sk_ram_1r1w.sv sk_meter_profiles.sv sk_meter_mem.sv sk_meter_loop.sv sk_meter_issue.sv sk_meter.sv sk_meter_order.sv sk_meter_fv.sv
deep2: read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL --top sk_meter_fv -G RULES=4 -G LANES=2 -G APPLY=0 -G FRAME_BITS=1 -G FINISH_BITS=1 sk_pkg.sv sk_secded_model.sv sk_ram_macro_1r1w.sv sk_ram_mux.sv sk_ram_1r1w.sv sk_meter_profiles.sv sk_meter_mem.sv sk_meter_loop.sv sk_meter_issue.sv sk_meter.sv sk_meter_order.sv sk_meter_fv.sv
cover2: read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL --top sk_meter_fv -G RULES=4 -G LANES=2 -G APPLY=0 -G FRAME_BITS=1 -G FINISH_BITS=1 sk_pkg.sv sk_secded_model.sv sk_ram_macro_1r1w.sv sk_ram_mux.sv sk_ram_1r1w.sv sk_meter_profiles.sv sk_meter_mem.sv sk_meter_loop.sv sk_meter_issue.sv sk_meter.sv sk_meter_order.sv sk_meter_fv.sv
cover_apply1: read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL --top sk_meter_fv -G RULES=4 -G LANES=1 -G APPLY=1 -G FRAME_BITS=3 -G FINISH_BITS=5 sk_pkg.sv sk_secded_model.sv sk_ram_macro_1r1w.sv sk_ram_mux.sv sk_ram_1r1w.sv sk_meter_profiles.sv sk_meter_mem.sv sk_meter_loop.sv sk_meter_issue.sv sk_meter.sv sk_meter_order.sv sk_meter_fv.sv
apply1: read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL --top sk_meter_fv -G RULES=4 -G LANES=1 -G APPLY=1 -G FRAME_BITS=3 -G FINISH_BITS=5 sk_pkg.sv sk_secded_model.sv sk_ram_macro_1r1w.sv sk_ram_mux.sv sk_ram_1r1w.sv sk_meter_profiles.sv sk_meter_mem.sv sk_meter_loop.sv sk_meter_issue.sv sk_meter.sv sk_meter_order.sv sk_meter_fv.sv
apply2: read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL --top sk_meter_fv -G RULES=4 -G LANES=2 -G APPLY=1 -G FRAME_BITS=3 -G FINISH_BITS=5 sk_pkg.sv sk_secded_model.sv sk_ram_macro_1r1w.sv sk_ram_mux.sv sk_ram_1r1w.sv sk_meter_profiles.sv sk_meter_mem.sv sk_meter_loop.sv sk_meter_issue.sv sk_meter.sv sk_meter_order.sv sk_meter_fv.sv
codec: !sed -e 's/\$onehot(syndrome)/(syndrome != 0 \&\& (syndrome \& (syndrome - 1)) == 0)/' sk_secded_dec.sv > sk_secded_dec_read.sv
codec68: read_slang -D FORMAL --top sk_secded_fv -G DATA_W=68 sk_pkg.sv sk_secded_enc.sv sk_secded_dec_read.sv sk_secded_fv.sv
codec69: read_slang -D FORMAL --top sk_secded_fv -G DATA_W=69 sk_pkg.sv sk_secded_enc.sv sk_secded_dec_read.sv sk_secded_fv.sv
~codec: prep -top sk_meter_fv
codec: prep -top sk_secded_fv

[files]
../../rtl/sk_pkg.sv
../../rtl/sk_secded_enc.sv
../../rtl/sk_secded_dec.sv
../../rtl/sk_ram_macro_1r1w.sv
../../rtl/sk_ram_mux.sv
../../rtl/sk_ram_1r1w.sv
../../rtl/sk_meter_profiles.sv
../../rtl/sk_meter_mem.sv
../../rtl/sk_meter_loop.sv
../../rtl/sk_meter_issue.sv
../../rtl/sk_meter.sv
sk_meter_order.sv
sk_meter_fv.sv
sk_secded_model.sv
sk_secded_fv.sv
