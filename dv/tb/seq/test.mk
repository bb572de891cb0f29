# Control testbench (register file, sequencer, AXI master), one run per build

RTL_DIR ?= rtl
SEQ_SOURCES = $(addprefix $(RTL_DIR)/,dwd_regs.v dwd_seq.v dwd_seq_fetch.v dwd_seq_flags.v dwd_seq_status.v \
  dwd_axi_master.v dwd_ram_1r1w.v) dv/checkers/dwd_seq_checker.sv \
  dv/checkers/dwd_regs_checker.sv dv/checkers/dwd_axi_master_checker.sv dv/tb/seq/tb_seq.sv

UNIT_TESTS += seq_large seq_small

run-seq_%:
	$(call run_test,seq_$*,$(SIM) $(call SIM_SEED,$(SEED)) -I$(RTL_DIR)/include $(SEQ_SOURCES) \
	  --top tb_seq -GLANES=$(LANES_$*) -GUNITS=$(UNITS_$*))
