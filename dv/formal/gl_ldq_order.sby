[tasks]
store
flush
exposed

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -D FORMAL gl_pkg.sv gl_ldq_pkg.sv gl_ldq_order.sv gl_formal_reset.sv gl_ldq_order_env.sv --top gl_ldq_order_env
prep -top gl_ldq_order_env
memory_map
store: chformal -remove gl_ldq_order_env/u_order.f_flush_oldest gl_ldq_order_env/u_order.f_flush_moves_older gl_ldq_order_env/u_order.f_exposed_kept gl_ldq_order_env/u_order.f_exposed_flagged
flush: chformal -remove gl_ldq_order_env/u_order.f_store_flagged gl_ldq_order_env/u_order.f_exposed_kept gl_ldq_order_env/u_order.f_exposed_flagged
exposed: chformal -remove gl_ldq_order_env/u_order.f_store_flagged gl_ldq_order_env/u_order.f_flush_oldest gl_ldq_order_env/u_order.f_flush_moves_older

[files]
../../rtl/common/gl_pkg.sv
../../rtl/ldq/gl_ldq_pkg.sv
../../rtl/ldq/gl_ldq_order.sv
gl_formal_reset.sv
gl_ldq_order_env.sv
