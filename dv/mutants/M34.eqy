# ============================================================================
# M34.eqy : equivalence of planted fault M34 in sir_fs_lag.v
# ============================================================================
# Run from the repository root: eqy -f -d build/eqy-M34 dv/mutants/M34.eqy
#
# M34 also loads ang_sum on clocks without a vectoring result. ang_sum is read
# only through u_ang_q of sir_fs_seq into upd_phase, which a slot takes only
# with upd_valid, one clock after vec_done, and vec_done follows exactly the
# clocks on which both versions load the same angle. The proof covers the
# whole lane, which holds every reader. The store-side submodules (derot with
# its CORDIC, mac, norm) are the same in both versions and left as black
# boxes, so their inputs are compared and their outputs are shared.
# The names that differ between the versions, or that carry the relation
# above, are left unmatched so that one partition holds it.

[gold]
read_verilog -Irtl/common rtl/frame_sync/sir_fs_slot.v rtl/frame_sync/sir_fs_jobs.v rtl/frame_sync/sir_fs_seq.v rtl/frame_sync/sir_fs_lane.v rtl/frame_sync/sir_fs_lag.v
read_verilog -Irtl/common -lib rtl/frame_sync/sir_fs_derot.v rtl/frame_sync/sir_fs_mac.v rtl/frame_sync/sir_fs_norm.v
prep -top sir_fs_lane
flatten
memory_map
opt_clean

[gate]
exec -expect-return 0 -- mkdir -p build/mutant-M34 && sed 's/if (cd_vec \&\& cd_out_tag\[0\]) begin/if (cd_vec || cd_out_tag[0]) begin/' rtl/frame_sync/sir_fs_lag.v > build/mutant-M34/sir_fs_lag.v && ! cmp -s rtl/frame_sync/sir_fs_lag.v build/mutant-M34/sir_fs_lag.v
read_verilog -Irtl/common rtl/frame_sync/sir_fs_slot.v rtl/frame_sync/sir_fs_jobs.v rtl/frame_sync/sir_fs_seq.v rtl/frame_sync/sir_fs_lane.v build/mutant-M34/sir_fs_lag.v
read_verilog -Irtl/common -lib rtl/frame_sync/sir_fs_derot.v rtl/frame_sync/sir_fs_mac.v rtl/frame_sync/sir_fs_norm.v
prep -top sir_fs_lane
flatten
memory_map
opt_clean

[match *]
gold-nomatch *ang_sum*
gold-nomatch *u_ang_q*
gold-nomatch *upd_phase*
gold-nomatch *upd_ang*
gold-nomatch *vec_done
gold-nomatch *upd_valid
gold-nomatch *upd_ack

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 6
engine smtbmc bitwuzla
