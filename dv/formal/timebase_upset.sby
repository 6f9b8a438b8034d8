[options]
mode prove
timeout 600
depth 1

[engines]
smtbmc yices

[script]
read_slang -D KHB_PROOF_SIZE --top khb_timebase_miter khb_pkg.sv khb_timebase_if.sv khb_tmr_reg.sv khb_timebase.sv khb_timebase_miter.sv
hierarchy -check -top khb_timebase_miter
proc
connect -port $driver$u_upset.u_phase.copy[0] D phase_copy_d[2:0]
connect -port $driver$u_upset.u_phase.copy[1] D phase_copy_d[5:3]
connect -port $driver$u_upset.u_phase.copy[2] D phase_copy_d[8:6]
connect -port $driver$u_upset.u_write_ptr.copy[0] D write_copy_d[4:0]
connect -port $driver$u_upset.u_write_ptr.copy[1] D write_copy_d[9:5]
connect -port $driver$u_upset.u_write_ptr.copy[2] D write_copy_d[14:10]
connect -port $driver$u_upset.u_trigger_ptr.copy[0] D trigger_copy_d[4:0]
connect -port $driver$u_upset.u_trigger_ptr.copy[1] D trigger_copy_d[9:5]
connect -port $driver$u_upset.u_trigger_ptr.copy[2] D trigger_copy_d[14:10]
connect -port $driver$u_upset.u_expiry_ptr.copy[0] D expiry_copy_d[4:0]
connect -port $driver$u_upset.u_expiry_ptr.copy[1] D expiry_copy_d[9:5]
connect -port $driver$u_upset.u_expiry_ptr.copy[2] D expiry_copy_d[14:10]
flatten
check -assert

[files]
../../rtl/common/khb_pkg.sv
../../rtl/interfaces/khb_timebase_if.sv
../../rtl/common/khb_tmr_reg.sv
../../rtl/timebase/khb_timebase.sv
khb_timebase_miter.sv
