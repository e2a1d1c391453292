# Decision-directed tracking, original against mutant M17

# Delete logic outside the input cone of the outputs on both sides before matching. With
# SYNTHESIS defined the assertions are left out and segment_r reaches no output, but left in
# place it would be matched by name and fail on its reset value.

[gold]
read_slang -D SYNTHESIS gold/rtl/common/pbd_pkg.sv gold/rtl/symdp/pbd_symdp_pkg.sv gold/rtl/symdp/pbd_symdp_mult.sv gold/rtl/symdp/pbd_symdp_rotate.sv gold/rtl/symdp/pbd_track_cordic.sv gold/rtl/symdp/pbd_track_dd.sv --top pbd_track_dd
prep -top pbd_track_dd
flatten
memory_map
splitcells
select -set live o:* %ci*
delete c:* @live %d

[gate]
read_slang -D SYNTHESIS gate/rtl/common/pbd_pkg.sv gate/rtl/symdp/pbd_symdp_pkg.sv gate/rtl/symdp/pbd_symdp_mult.sv gate/rtl/symdp/pbd_symdp_rotate.sv gate/rtl/symdp/pbd_track_cordic.sv gate/rtl/symdp/pbd_track_dd.sv --top pbd_track_dd
prep -top pbd_track_dd
flatten
memory_map
splitcells
select -set live o:* %ci*
delete c:* @live %d

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 5
