[tasks]
free
current
complete
lines
counts
outcome
own
victim

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -D FORMAL gl_pkg.sv gl_mshr_pkg.sv gl_mshr_alloc.sv gl_formal_reset.sv gl_mshr_alloc_env.sv --top gl_mshr_alloc_env
prep -top gl_mshr_alloc_env
memory_map
free: chformal -remove gl_mshr_alloc_env/f_matches_current gl_mshr_alloc_env/f_matches_complete gl_mshr_alloc_env/u_alloc.f_alloc_new_line gl_mshr_alloc_env/f_lines_unique gl_mshr_alloc_env/f_counts_in_limit gl_mshr_alloc_env/u_alloc.f_outcome_named gl_mshr_alloc_env/u_alloc.f_merge_unfilled gl_mshr_alloc_env/u_alloc.f_one_owner gl_mshr_alloc_env/u_alloc.f_own_named gl_mshr_alloc_env/u_alloc.f_set_spaced gl_mshr_alloc_env/u_alloc.f_victim_checked
current: chformal -remove gl_mshr_alloc_env/f_matches_complete gl_mshr_alloc_env/u_alloc.f_alloc_new_line gl_mshr_alloc_env/f_lines_unique gl_mshr_alloc_env/f_counts_in_limit gl_mshr_alloc_env/u_alloc.f_outcome_named gl_mshr_alloc_env/u_alloc.f_merge_unfilled gl_mshr_alloc_env/u_alloc.f_one_owner gl_mshr_alloc_env/u_alloc.f_own_named gl_mshr_alloc_env/u_alloc.f_set_spaced gl_mshr_alloc_env/u_alloc.f_victim_checked
current: chformal -assert2assume gl_mshr_alloc_env/u_alloc.f_alloc_free_entry gl_mshr_alloc_env/u_alloc.f_wbb_free_entry gl_mshr_alloc_env/f_previous_current
complete: chformal -remove gl_mshr_alloc_env/f_matches_current gl_mshr_alloc_env/u_alloc.f_alloc_new_line gl_mshr_alloc_env/f_lines_unique gl_mshr_alloc_env/f_counts_in_limit gl_mshr_alloc_env/u_alloc.f_outcome_named gl_mshr_alloc_env/u_alloc.f_merge_unfilled gl_mshr_alloc_env/u_alloc.f_one_owner gl_mshr_alloc_env/u_alloc.f_own_named gl_mshr_alloc_env/u_alloc.f_set_spaced gl_mshr_alloc_env/u_alloc.f_victim_checked
complete: chformal -assert2assume gl_mshr_alloc_env/u_alloc.f_alloc_free_entry gl_mshr_alloc_env/u_alloc.f_wbb_free_entry gl_mshr_alloc_env/f_previous_current
lines: chformal -remove gl_mshr_alloc_env/f_counts_in_limit gl_mshr_alloc_env/u_alloc.f_outcome_named gl_mshr_alloc_env/u_alloc.f_merge_unfilled gl_mshr_alloc_env/u_alloc.f_one_owner gl_mshr_alloc_env/u_alloc.f_own_named gl_mshr_alloc_env/u_alloc.f_set_spaced gl_mshr_alloc_env/u_alloc.f_victim_checked
lines: chformal -assert2assume gl_mshr_alloc_env/u_alloc.f_alloc_free_entry gl_mshr_alloc_env/u_alloc.f_wbb_free_entry gl_mshr_alloc_env/f_previous_current gl_mshr_alloc_env/f_matches_current gl_mshr_alloc_env/f_matches_complete
counts: chformal -remove gl_mshr_alloc_env/u_alloc.f_outcome_named gl_mshr_alloc_env/u_alloc.f_merge_unfilled gl_mshr_alloc_env/u_alloc.f_one_owner gl_mshr_alloc_env/u_alloc.f_own_named gl_mshr_alloc_env/u_alloc.f_set_spaced gl_mshr_alloc_env/u_alloc.f_victim_checked
counts: chformal -assert2assume gl_mshr_alloc_env/u_alloc.f_alloc_free_entry gl_mshr_alloc_env/u_alloc.f_wbb_free_entry gl_mshr_alloc_env/f_previous_current gl_mshr_alloc_env/f_matches_current gl_mshr_alloc_env/f_matches_complete gl_mshr_alloc_env/u_alloc.f_alloc_new_line gl_mshr_alloc_env/f_lines_unique
outcome: chformal -remove gl_mshr_alloc_env/u_alloc.f_own_named gl_mshr_alloc_env/u_alloc.f_set_spaced gl_mshr_alloc_env/u_alloc.f_victim_checked
outcome: chformal -assert2assume gl_mshr_alloc_env/u_alloc.f_alloc_free_entry gl_mshr_alloc_env/u_alloc.f_wbb_free_entry gl_mshr_alloc_env/f_previous_current gl_mshr_alloc_env/f_matches_current gl_mshr_alloc_env/f_matches_complete gl_mshr_alloc_env/u_alloc.f_alloc_new_line gl_mshr_alloc_env/f_lines_unique gl_mshr_alloc_env/f_counts_in_limit
own: chformal -remove gl_mshr_alloc_env/u_alloc.f_outcome_named gl_mshr_alloc_env/u_alloc.f_merge_unfilled gl_mshr_alloc_env/u_alloc.f_one_owner gl_mshr_alloc_env/u_alloc.f_set_spaced gl_mshr_alloc_env/u_alloc.f_victim_checked
own: chformal -assert2assume gl_mshr_alloc_env/u_alloc.f_alloc_free_entry gl_mshr_alloc_env/u_alloc.f_wbb_free_entry gl_mshr_alloc_env/f_previous_current gl_mshr_alloc_env/f_matches_current gl_mshr_alloc_env/f_matches_complete gl_mshr_alloc_env/u_alloc.f_alloc_new_line gl_mshr_alloc_env/f_lines_unique gl_mshr_alloc_env/f_counts_in_limit
victim: chformal -remove gl_mshr_alloc_env/u_alloc.f_outcome_named gl_mshr_alloc_env/u_alloc.f_merge_unfilled gl_mshr_alloc_env/u_alloc.f_one_owner gl_mshr_alloc_env/u_alloc.f_own_named
victim: chformal -assert2assume gl_mshr_alloc_env/u_alloc.f_alloc_free_entry gl_mshr_alloc_env/u_alloc.f_wbb_free_entry gl_mshr_alloc_env/f_previous_current gl_mshr_alloc_env/f_matches_current gl_mshr_alloc_env/f_matches_complete gl_mshr_alloc_env/u_alloc.f_alloc_new_line gl_mshr_alloc_env/f_lines_unique gl_mshr_alloc_env/f_counts_in_limit

[files]
../../rtl/common/gl_pkg.sv
../../rtl/mshr/gl_mshr_pkg.sv
../../rtl/mshr/gl_mshr_alloc.sv
gl_formal_reset.sv
gl_mshr_alloc_env.sv
