dv/checkers/pfd_rst_sync_checker.sv
dv/checkers/pfd_rst_local_checker.sv
dv/checkers/pfd_ram_sp_checker.sv
dv/checkers/pfd_ram_tp_checker.sv
dv/checkers/pfd_skid_checker.sv
dv/checkers/pfd_fifo_checker.sv
