[tasks]
store full store_check
flush full flush_check
exposed full exposed_check
store_4 reduced store_check
flush_4 reduced flush_check
exposed_4 reduced exposed_check

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
full: read_slang -U SYNTHESIS -D FORMAL gl_pkg.sv gl_ldq_pkg.sv gl_ldq_order.sv gl_formal_reset.sv gl_ldq_order_env.sv --top gl_ldq_order_env
reduced: read_slang -U SYNTHESIS -D FORMAL -G ENTRIES=4 gl_pkg.sv gl_ldq_pkg.sv gl_ldq_order.sv gl_formal_reset.sv gl_ldq_order_env.sv --top gl_ldq_order_env
prep -top gl_ldq_order_env
memory_map
store_check: chformal -remove gl_ldq_order_env/u_order.f_flush_oldest gl_ldq_order_env/u_order.f_flush_moves_older gl_ldq_order_env/u_order.f_exposed_kept gl_ldq_order_env/u_order.f_exposed_flagged
flush_check: chformal -remove gl_ldq_order_env/u_order.f_store_flagged gl_ldq_order_env/u_order.f_exposed_kept gl_ldq_order_env/u_order.f_exposed_flagged
exposed_check: chformal -remove gl_ldq_order_env/u_order.f_store_flagged gl_ldq_order_env/u_order.f_flush_oldest gl_ldq_order_env/u_order.f_flush_moves_older

[files]
../../rtl/common/gl_pkg.sv
../../rtl/ldq/gl_ldq_pkg.sv
../../rtl/ldq/gl_ldq_order.sv
gl_formal_reset.sv
gl_ldq_order_env.sv
