# M028 of dv/mutants/table.tsv: the reset value of the event emitter's job
# register. The queue takes the job only with job_valid, which is low after
# reset and high only in the cycle after an emit has loaded the register.
[options]
splitnets on

[gold]
read_slang -D SYNTHESIS tce_pkg.sv tce_ingress_pkg.sv tce_ingress_events.sv tce_ingress_events_eqy.sv --top tce_ingress_events_eqy
prep -top tce_ingress_events_eqy

[gate]
read_slang -D SYNTHESIS tce_pkg.sv tce_ingress_pkg.sv mutant/tce_ingress_events.sv tce_ingress_events_eqy.sv --top tce_ingress_events_eqy
prep -top tce_ingress_events_eqy

[script]
flatten

[match *]
gold-nomatch u_events.job*
gate-nomatch u_events.job*
gold-nomatch /^job\[[0-9]+\]$/
gate-nomatch /^job\[[0-9]+\]$/

[partition *]
amend job_valid

[strategy sat]
use sat
depth 4
