[tasks]
staged_entries_distinct
no_write_after_refused_check
write_after_every_check
no_write_after_refused_write
applied_wrote_every_entry
refused_wrote_nothing
partial_stopped_at_refusal
unwritten_names_the_rest
checks_in_staging_order
writes_in_commit_order
applied_without_refusal
refusal_names_entry_and_code
unwritten_from_refusal
staged_count_matches
requests_under_hold
reach

[options]
~reach: mode prove
reach: mode cover
reach: depth 40
timeout 900

[engines]
~reach: abc pdr
reach: smtbmc bitwuzla

[script]
read_slang -DFORMAL -USYNTHESIS --top batch_formal_tb tu_pkg.sv tu_cfg_batch.sv batch_formal_tb.sv
prep -top batch_formal_tb
staged_entries_distinct: chformal -remove t:$check c:*staged_entries_distinct %d
no_write_after_refused_check: chformal -remove t:$check c:*no_write_after_refused_check %d
write_after_every_check: chformal -remove t:$check c:*write_after_every_check %d
no_write_after_refused_write: chformal -remove t:$check c:*no_write_after_refused_write %d
applied_wrote_every_entry: chformal -remove t:$check c:*applied_wrote_every_entry %d
refused_wrote_nothing: chformal -remove t:$check c:*refused_wrote_nothing %d
partial_stopped_at_refusal: chformal -remove t:$check c:*partial_stopped_at_refusal %d
unwritten_names_the_rest: chformal -remove t:$check c:*unwritten_names_the_rest %d
checks_in_staging_order: chformal -remove t:$check c:*checks_in_staging_order %d
writes_in_commit_order: chformal -remove t:$check c:*writes_in_commit_order %d
applied_without_refusal: chformal -remove t:$check c:*applied_without_refusal %d
refusal_names_entry_and_code: chformal -remove t:$check c:*refusal_names_entry_and_code %d
unwritten_from_refusal: chformal -remove t:$check c:*unwritten_from_refusal %d
staged_count_matches: chformal -remove t:$check c:*staged_count_matches %d
requests_under_hold: chformal -remove t:$check c:*requests_under_hold %d
reach: chformal -assert -remove

[files]
rtl/tu_pkg.sv
rtl/tu_cfg_batch.sv
dv/formal/batch/batch_formal_tb.sv
