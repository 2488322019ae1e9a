rtl/common/bw_ram_sp_checker.sv
rtl/common/bw_fifo_checker.sv
rtl/common/bw_fifo_ram_checker.sv
