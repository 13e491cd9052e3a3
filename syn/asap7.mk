# ============================================================================
# asap7.mk : ASAP7 library settings for synthesis
# ============================================================================

FLOW_HOME   ?= /opt/orfs/flow
ASAP7_LIB   := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_VT    := RVT

# Slow corner, used for timing closure
ASAP7_SS_LIBS := \
  $(ASAP7_LIB)/asap7sc7p5t_AO_$(ASAP7_VT)_SS_nldm_211120.lib.gz     \
  $(ASAP7_LIB)/asap7sc7p5t_INVBUF_$(ASAP7_VT)_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_OA_$(ASAP7_VT)_SS_nldm_211120.lib.gz     \
  $(ASAP7_LIB)/asap7sc7p5t_SEQ_$(ASAP7_VT)_SS_nldm_220123.lib       \
  $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_$(ASAP7_VT)_SS_nldm_211120.lib.gz

# Fast corner, for hold in the timing of assembled units
ASAP7_FF_LIBS := \
  $(ASAP7_LIB)/asap7sc7p5t_AO_$(ASAP7_VT)_FF_nldm_211120.lib.gz     \
  $(ASAP7_LIB)/asap7sc7p5t_INVBUF_$(ASAP7_VT)_FF_nldm_220122.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_OA_$(ASAP7_VT)_FF_nldm_211120.lib.gz     \
  $(ASAP7_LIB)/asap7sc7p5t_SEQ_$(ASAP7_VT)_FF_nldm_220123.lib       \
  $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_$(ASAP7_VT)_FF_nldm_211120.lib.gz

# Register-file macro of the AXI5 network interface data buffers
ASAP7_RF_LIB := $(ASAP7_LIB)/fakeregfile_128x64.lib
