export SPT_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))..)
export SPT_DESIGN ?= spt_top_array
SPT_FILE_LIST := rtl/$(if $(filter spt_top_reduced,$(SPT_DESIGN)),spt_reduced,spt_array).f

export PLATFORM = asap7
export DESIGN_NAME = $(SPT_DESIGN)
export DESIGN_NICKNAME = $(SPT_DESIGN)
export VERILOG_FILES := $(shell $(SPT_ROOT)/scripts/flist.sh $(SPT_ROOT) $(SPT_FILE_LIST))
export SDC_FILE = $(SPT_ROOT)/syn/constraint.sdc

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_DEFINES = -D SPT_ASAP7_MACROS

# Parts whose lane count is a module parameter are synthesized and laid out at a reduced count,
# under the layout size, and keep the package count inside their unit. The flow does not see a
# change of the count, so the part's old results must be removed before it is run at another.
PNR_PARAMS_spt_rot_mac ?= LaneCount 4
PNR_PARAMS_spt_qrd_lanes ?= LaneCount 2
PNR_PARAMS_spt_qrd_pivot ?= LaneCount 3
export VERILOG_TOP_PARAMS ?= $(PNR_PARAMS_$(SPT_DESIGN))

# arithmetic maps through the generic flow, not the platform adder cells
export ADDER_MAP_FILE :=

# macros
export ADDITIONAL_LEFS = $(sort $(wildcard $(PLATFORM_DIR)/lef/fakeram7_*.lef $(PLATFORM_DIR)/lef/fakeregfile_*.lef))
export ADDITIONAL_LIBS = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram7_*.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile_*.lib))
export GDS_ALLOW_EMPTY = fake.*
# The store's 88 register-file macros are small and take their clock pins on one vertical edge.
# With the common halo they pack into arrays without rows between them, so the clock buffers of
# their pins were legalized up to 144 um away. The wider horizontal halo leaves rows beside the pins.
# The egress's 96 macros showed the same fault and take the same halo, pin and clock-tree settings.
# The antenna stream part, whose 32 macros and input register are written from its pins, missed
# hold at 2,971 endpoints after clock-tree synthesis at the common settings, and takes them too.
# With this halo its macros fill 85 % of a core at 40 %, and its layout stops in macro placement.
# The Q buffer of the rotation has the same form, 32 macros written from an input register.
ifneq ($(filter spt_rstore spt_egress spt_ingress_ant_stream spt_rot_qbuf,$(SPT_DESIGN)),)
export MACRO_PLACE_HALO = 6 2
export MACRO_ROWS_HALO_X = 1
endif
export MACRO_PLACE_HALO ?= 2 2

# The list's one register-file macro goes to the middle of the core, because the macro placer put
# it 2 um from the left edge, beside the densest run of pins, and global routing overflowed there.
ifeq ($(SPT_DESIGN),spt_tse_list)
export POST_MACRO_PLACE_TCL = $(SPT_ROOT)/syn/pnr_list_macro.tcl
endif

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
# spt_llr has 5,122 pins and spt_tse_apri 5,222, which need a longer perimeter than their cells
# give at 40 %
ifeq ($(SPT_DESIGN),spt_llr)
export CORE_UTILIZATION ?= 18
endif
ifeq ($(SPT_DESIGN),spt_tse_apri)
export CORE_UTILIZATION ?= 22
endif
# At 40 % the egress routes with overflow, the channel tracker, the register file and the antenna
# element table end detailed routing with thousands of violations, and the store cannot place the
# hold buffers of its input pins, so these five are spread out. The Q buffer is spread out for the
# wide macro halo above.
ifneq ($(filter spt_egress spt_ingress_track spt_ingress_ant_table spt_csr spt_rstore spt_rot_qbuf,$(SPT_DESIGN)),)
export CORE_UTILIZATION ?= 25
export PLACE_DENSITY ?= 0.45
endif
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT = 100

# The store's clock tree is longer than its minimum input delay at the fast corner, so the clock
# pin is placed at the middle of an edge and the wide input ports still need extra hold buffers.
# The list takes the same pin, because its radius output is combinational from the last search
# stage and had 7.9 ps of setup slack after clock-tree synthesis with the pin at a corner.
ifneq ($(filter spt_rstore spt_tse_list spt_egress spt_ingress_ant_stream spt_rot_qbuf,$(SPT_DESIGN)),)
export PRE_IO_PLACEMENT_TCL = $(SPT_ROOT)/syn/pnr_clock_pin.tcl
endif
# Every macro of the store, the egress, the antenna stream and the Q buffer gets a leaf buffer of its
# own beside its clock pins.
ifneq ($(filter spt_rstore spt_egress spt_ingress_ant_stream spt_rot_qbuf,$(SPT_DESIGN)),)
export PRE_CTS_TCL = $(SPT_ROOT)/syn/pnr_hold_buffers.tcl
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -macro_clustering_size 2 \
  -macro_clustering_max_diameter 5
endif

# hold repair aims past zero, because the fast-corner slack moves by a few ps once the routes
# are extracted and the repair would otherwise stop just short
export HOLD_SLACK_MARGIN ?= 20
# setup repair of the list aims past zero for the same reason, on its radius output
ifeq ($(SPT_DESIGN),spt_tse_list)
export SETUP_SLACK_MARGIN = 50
endif

# per-corner slack, cell count and unrouted nets of the finished layout
export POST_FINAL_REPORT_TCL = $(SPT_ROOT)/syn/pnr_signoff.tcl
