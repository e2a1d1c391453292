rtl/symdp/pbd_symdp_pkg.sv
rtl/symdp/pbd_symdp_mult.sv
rtl/symdp/pbd_symdp_rotate.sv
rtl/symdp/pbd_symdp_outreg.sv
rtl/symdp/pbd_symdp_mf.sv
rtl/symdp/pbd_symdp_farrow.sv
rtl/symdp/pbd_symdp_reader.sv
rtl/symdp/pbd_symdp_symgen.sv
rtl/symdp/pbd_symdp_earliest.sv
rtl/symdp/pbd_symdp_sched.sv
rtl/symdp/pbd_symdp.sv
rtl/symdp/pbd_track_cordic.sv
rtl/symdp/pbd_track_gains.sv
rtl/symdp/pbd_track_gardner.sv
rtl/symdp/pbd_track_mac.sv
rtl/symdp/pbd_track_closer.sv
rtl/symdp/pbd_track_dd.sv
rtl/symdp/pbd_track_refine.sv
rtl/symdp/pbd_track_readout.sv
rtl/symdp/pbd_track.sv
