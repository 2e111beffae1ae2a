# M035 of dv/mutants/table.tsv: the reset value of s3_load_q in the pair
# check. The register is loaded in every cycle after reset and read only
# while s3_point_q is set, which resets low.
[options]
splitnets on

[gold]
read_slang -D SYNTHESIS tce_pkg.sv tce_job_pkg.sv tce_job_pair.sv --top tce_job_pair
prep -top tce_job_pair

[gate]
read_slang -D SYNTHESIS tce_pkg.sv tce_job_pkg.sv mutant/tce_job_pair.sv --top tce_job_pair
prep -top tce_job_pair

[match *]
gold-nomatch s3_load_q*
gate-nomatch s3_load_q*
gold-nomatch s3_point_q*
gate-nomatch s3_point_q*

[partition *]
amend max_load

[strategy sat]
use sat
depth 4
