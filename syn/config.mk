# synthesis of the whole switch for ASAP7 at the slow corner

SYN_TOP       := alk_switch
SYN_BUILDS    := 16 4
SYN_SDC       := syn/alk_switch.sdc
SYN_INCLUDES  := rtl/include
SYN_DEFINES   := ALK_ASAP7
# the macro boxes carry ports only, the libraries below give their timing
SYN_FILELISTS := rtl/lib/asap7_boxes.f rtl/alk_switch.f

PLATFORM_DIR  ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR   := $(PLATFORM_DIR)/lib/NLDM
SYN_CELL_LIBS := $(SYN_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                 $(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                 $(SYN_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                 $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                 $(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_MACROS    := fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32 fakeram7_256x34 \
                 fakeram_256x128 fakeram_256x64 fakeram_512x8 fakeram7_128x64 \
                 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
# macro libraries last, the first library sets the time unit
SYN_LIBS      := $(SYN_CELL_LIBS) $(foreach m,$(SYN_MACROS),$(SYN_LIB_DIR)/$(m).lib)
SYN_DONT_USE  := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYN_PATHS     := 1000
