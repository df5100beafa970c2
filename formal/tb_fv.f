formal/tme_fv_fifo_dut.sv
formal/tme_fv_fifo.sv
formal/tme_fv_skid_dut.sv
formal/tme_fv_skid.sv
formal/tme_fv_rd_dut.sv
formal/tme_fv_rd.sv
formal/tb_fv.sv
