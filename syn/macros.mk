# ASAP7 libraries at the slow corner and the memory macros of the RAM wrappers

FLOW_HOME ?= /opt/orfs/flow
ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(ASAP7_DIR)/lib/NLDM
ASAP7_LEF_DIR := $(ASAP7_DIR)/lef

# RVT standard cells, SS corner
ASAP7_SS_LIBS := \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
ASAP7_TECH_LEF := $(ASAP7_LEF_DIR)/asap7_tech_1x_201209.lef
ASAP7_CELL_LEF := $(ASAP7_LEF_DIR)/asap7sc7p5t_28_R_1x_220121a.lef

# The platform's own list of cells that layout does not take
ASAP7_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Macros that bz_ram_sp and bz_ram_dp instantiate. The macro Liberty files
# time in ns, so they are read after the cell libraries, which set ps. The
# layout config takes these as ADDITIONAL_LEFS and ADDITIONAL_LIBS.
BZ_MACROS := \
	fakeram7_2048x39 \
	fakeram7_256x256 \
	fakeram_256x128 \
	fakeram_256x64 \
	fakeram7_256x32 \
	fakeram7_64x256 \
	fakeram7_64x28 \
	fakeram7_64x25 \
	fakeregfile_128x64 \
	fakeregfile_64x64
BZ_MACRO_LEFS := $(addprefix $(ASAP7_LEF_DIR)/,$(addsuffix .lef,$(BZ_MACROS)))
BZ_MACRO_LIBS := $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(BZ_MACROS)))

# The register files' M4 obstruction stops 0.1 um short of the pin edge, where
# the macros' M4 supply rails start 0.024 um from the pins. The router placed
# pin vias in that gap and left about a hundred spacing violations at every
# register file, so the layout reads copies whose M4 obstruction covers the
# whole macro, as the other macros' do. The copies are written outside the
# repository by scripts/macro_lef.py.
BZ_PNR_LEF_DIR ?= /tmp/bronzite-pnr-lef
BZ_PNR_LEF_FIXES := fakeregfile_128x64 fakeregfile_64x64
BZ_PNR_MACRO_LEFS := $(foreach macro,$(BZ_MACROS),$(if $(filter $(macro),$(BZ_PNR_LEF_FIXES)),$(BZ_PNR_LEF_DIR)/$(macro).lef,$(ASAP7_LEF_DIR)/$(macro).lef))
