# ASAP7 libraries for synthesis at the slow corner (the platform's WC NLDM set, RVT)
FLOW_HOME ?= /opt/orfs/flow
ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB := $(ASAP7_DIR)/lib/NLDM

SYN_LIBS_WC := \
	$(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# one Liberty file per macro that the RAM wrappers can place
SYN_MACRO_LIBS := $(foreach m,$(MACRO_NAMES),$(ASAP7_LIB)/$(m).lib)

SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYN_TIE_CELLS := TIELOx1_ASAP7_75t_R L TIEHIx1_ASAP7_75t_R H

# the kit's cell models for gate-level simulation, in the threshold voltage that synthesis reads
GATE_CELL_MODELS := $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v) $(ASAP7_DIR)/verilog/stdcell/empty.v
