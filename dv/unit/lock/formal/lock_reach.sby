# Bounded, depth 14: lock stage at 8 entries on three lines, 3 requests, past the first drain
[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang -D EDY_RAM_BEHAVIOURAL edy_pkg.sv edy_ram_pkg.sv edy_ram_sp.sv edy_lock_buf.sv edy_lock_in.sv edy_lock_park.sv edy_lock.sv edy_lock_order_chk.sv edy_lock_formal.sv --top edy_lock_formal -G ARRIVALS=3
prep -top edy_lock_formal

[files]
../../../../rtl/pkg/edy_pkg.sv
../../../../rtl/common/edy_ram_pkg.sv
../../../../rtl/common/edy_ram_sp.sv
../../../../rtl/np/edy_lock_buf.sv
../../../../rtl/np/edy_lock_in.sv
../../../../rtl/np/edy_lock_park.sv
../../../../rtl/np/edy_lock.sv
edy_lock_order_chk.sv
edy_lock_formal.sv
