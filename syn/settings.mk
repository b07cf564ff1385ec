# =============================================================================
# settings.mk : libraries, constraints and defines for synthesis
# =============================================================================

SYN_SDC       := syn/hdo_top.sdc
SYN_DEFINES   := HDO_ASAP7_MACROS
SYN_RESET     := rst_n

# ASAP7 slow corner. RVT cells come first because the first file sets the time
# unit, and the RAM macros, whose Liberty files are in ns, come last.
SYN_LIB_DIR   := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_CELL_LIBS := \
  $(SYN_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_MACRO_LIBS := \
  $(SYN_LIB_DIR)/fakeram7_64x256.lib \
  $(SYN_LIB_DIR)/fakeram_256x128.lib

# Same cells as the platform leaves out for layout
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Macros of one block only, added to SYN_MACRO_LIBS for that block
SYN_MACRO_LIBS_hdo_comb_top := $(SYN_LIB_DIR)/fakeram7_256x34.lib
