[tasks]
writes
events
cover

[options]
timeout 1800
writes: mode bmc
writes: depth 16
events: mode bmc
events: depth 20
cover: mode cover
cover: depth 20

[engines]
writes: abc bmc3
events: abc bmc3
cover: smtbmc yices

[script]
writes: read_slang -D INGRESS_WRITES_ONLY -D FORMAL -D SYNTHESIS tce_pkg.sv tce_ingress_pkg.sv tce_ingress_jobq.sv tce_ingress_events.sv tce_ingress_rec.sv tce_ingress_timer.sv tce_ingress_users.sv tce_ingress_rslots.sv tce_ingress_track.sv tce_ingress.sv tce_ingress_formal.sv --top tce_ingress_formal
events: read_slang -D INGRESS_EVENTS_ONLY -D INGRESS_RECORDS_CUT -D FORMAL -D SYNTHESIS tce_pkg.sv tce_ingress_pkg.sv tce_ingress_jobq.sv tce_ingress_events.sv tce_ingress_rec.sv tce_ingress_timer.sv tce_ingress_users.sv tce_ingress_rslots.sv tce_ingress_track.sv tce_ingress.sv tce_ingress_formal.sv --top tce_ingress_formal -G TICK_GAP=18 -G BOUND=18
cover: read_slang -D INGRESS_WRITES_ONLY -D FORMAL -D SYNTHESIS tce_pkg.sv tce_ingress_pkg.sv tce_ingress_jobq.sv tce_ingress_events.sv tce_ingress_rec.sv tce_ingress_timer.sv tce_ingress_users.sv tce_ingress_rslots.sv tce_ingress_track.sv tce_ingress.sv tce_ingress_formal.sv --top tce_ingress_formal
events: cutpoint w:u_ingress.job_free
prep -top tce_ingress_formal

[files]
../rtl/tce_pkg.sv
../rtl/tce_ingress_pkg.sv
../rtl/tce_ingress_jobq.sv
../rtl/tce_ingress_events.sv
../rtl/tce_ingress_rec.sv
../rtl/tce_ingress_timer.sv
../rtl/tce_ingress_users.sv
../rtl/tce_ingress_rslots.sv
../rtl/tce_ingress_track.sv
../rtl/tce_ingress.sv
tce_ingress_formal.sv
