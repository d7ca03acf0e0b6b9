# OpenROAD flow configuration for one Mweru-SpMV unit or build

export PLATFORM             = asap7
export DESIGN_NAME         ?= mw_fp_add
export DESIGN_NICKNAME      = $(DESIGN_NAME)

# Read the file list of the build unless MW_FILE_LIST names another, and
# follow its -f lines
MW_FILE_LIST               ?= $(MW_ROOT)/rtl/mw_$(BUILD_KIND).f
MW_LIST_FILES               = awk -v root=$(MW_ROOT) 'function list(name, line) { \
                                while ((getline line < name) > 0) { \
                                  if (line ~ /^-f /) list(root "/" substr(line, 4)); \
                                  else if (line ~ /^rtl\//) print root "/" line } \
                                close(name) } BEGIN { list(ARGV[1]) }'
export VERILOG_FILES        = $(shell $(MW_LIST_FILES) $(MW_FILE_LIST))
export VERILOG_INCLUDE_DIRS = $(MW_ROOT)/rtl

# Build the large configuration unless BUILD_KIND is small. slang ignores a
# parameter that the top module does not declare, so one set serves every unit.
# MW_PARAMS adds name and value pairs for the unit alone (DATA_W 72).
BUILD_KIND                 ?= large
ifeq ($(BUILD_KIND),small)
export VERILOG_DEFINES      = -DMW_ASAP7_CELLS -DMW_BUILD_SMALL
export VERILOG_TOP_PARAMS   = LANES 4 RD_PORTS 2 TILE_ENTRIES 4096 $(MW_BANK_PARAMS) $(MW_PARAMS)
MW_BANK_ROWS_mw_xbuf_bank   = 512
MW_BANK_ROWS_mw_ybuf_bank   = 1024
else
export VERILOG_DEFINES      = -DMW_ASAP7_CELLS
export VERILOG_TOP_PARAMS   = LANES 16 RD_PORTS 8 TILE_ENTRIES 16384 $(MW_BANK_PARAMS) $(MW_PARAMS)
MW_BANK_ROWS_mw_xbuf_bank   = 1024
MW_BANK_ROWS_mw_ybuf_bank   = 2048
endif

# Give a RAM bank built alone its build's depth, the tile's entries over the
# banks of its buffer. The banks declare no build parameter, and their default
# depths are the large build's.
MW_BANK_PARAMS              = $(if $(MW_BANK_ROWS_$(DESIGN_NAME)),ROWS $(MW_BANK_ROWS_$(DESIGN_NAME)))

# Leave the modules of MW_BLACKBOXES as black boxes, to time the paths between
# the other units of the top level in less time. Such a run is flattened,
# because the flow's hierarchy pass needs a cell cost for every module.
export SYNTH_BLACKBOXES     = $(MW_BLACKBOXES)

export SDC_FILE             = $(MW_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
ifeq ($(strip $(MW_BLACKBOXES)),)
export SYNTH_HIERARCHICAL   = 1
# Let slang elaborate each distinct module body once. Without instance caching
# it names a module after every instance path, so the 16 lanes, the read
# ports and the x buffer replicas would each be mapped on their own.
export SYNTH_SLANG_ARGS     = --disable-instance-caching=false
else
export SYNTH_HIERARCHICAL   = 0
endif
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO     = 2 2
export GDS_ALLOW_EMPTY      = fake.*
export ADDER_MAP_FILE       :=
export ADDITIONAL_LEFS      = $(wildcard $(PLATFORM_DIR)/lef/fakeram7_*.lef $(PLATFORM_DIR)/lef/fakeregfile_*.lef)
export ADDITIONAL_LIBS      = $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram7_*.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile_*.lib)
export CORE_UTILIZATION     = 40
export PLACE_DENSITY        = 0.55

# Layout settings, read by the pnr target only
# Units with macros get a lower utilization, so that the macros, their halos
# and the channels between them fit the core with room for the cells.
ifeq ($(MW_PNR),1)
export POST_FINAL_REPORT_TCL = $(MW_ROOT)/syn/pnr_corners.tcl
# Repair hold to 10 ps above zero after clock tree synthesis and global
# routing. Detailed routing and extraction still move the slack of a repaired
# path, and a flop holding its value through its enable mux ended 0.8 ps
# short at the fast corner when it was repaired to zero.
export HOLD_SLACK_MARGIN    = 10
ifneq ($(filter mw_ybuf_bank mw_xbuf_bank mw_xbuf_replica,$(DESIGN_NAME)),)
export CORE_UTILIZATION     = 30
export PLACE_DENSITY        = 0.50
# Repair hold to 30 ps above zero in a unit with macros. The y buffer bank
# repaired to 10 ps ended 4.8 ps short at the fast corner on a port-to-macro
# enable path once detailed routing had moved its wires.
export HOLD_SLACK_MARGIN    = 30
endif
# Place the small build's x buffer bank at 20%. At 30% its core is 85 um
# square, which holds one row of its six 42 um macros, and the six columns
# with their channels need 100 um. At 20% the core holds two rows.
ifeq ($(DESIGN_NAME)-$(BUILD_KIND),mw_xbuf_bank-small)
export CORE_UTILIZATION     = 20
endif
# Repair hold to 20 ps above zero in the x buffer bank and the small build's
# y buffer bank. Their write data and row ports drive the macro pins
# directly, against a macro hold time of 50 ps, and at 30 ps the repair
# after clock tree synthesis stopped at the flow's limit of buffers, 20% of
# the instances, which in these small cores are mostly tap cells.
ifneq ($(filter mw_xbuf_bank-% mw_ybuf_bank-small,$(DESIGN_NAME)-$(BUILD_KIND)),)
export HOLD_SLACK_MARGIN    = 20
endif
# Let hold repair after clock tree synthesis in the x buffer bank insert
# buffers up to 50% of the instances (see syn/pnr_buffer_limit.tcl). With a
# write path per half, 292 endpoints in the small build and 500 in the large
# one start short of the margin, the worst 70 ps and 113 ps below zero.
# Repaired without a limit, they took 1,260 buffers (39% of the instances)
# and 1,787 (36%), so the repair stopped at 20% and at 30% in both builds.
ifeq ($(DESIGN_NAME),mw_xbuf_bank)
export PRE_CTS_TCL          = $(MW_ROOT)/syn/pnr_buffer_limit.tcl
export MW_MAX_BUFFER_PERCENT = 50
endif
# Repair hold to 5 ps above zero in the write manager. Its 1,926 short paths
# end on the flops of the AXI write channel and the track FIFO, and at 10 ps
# the repair after clock tree synthesis stopped at the flow's limit of
# buffers with every one of them 4.5 ps or more above zero. Let that repair
# insert buffers up to 30% of the instances (see syn/pnr_buffer_limit.tcl).
# With the stop input, at the flow's 20% it stopped after 2,359 buffers in
# both builds, with every endpoint 1.1 ps or more above zero.
ifeq ($(DESIGN_NAME),mw_wr_mgr)
export HOLD_SLACK_MARGIN    = 5
export PRE_CTS_TCL          = $(MW_ROOT)/syn/pnr_buffer_limit.tcl
export MW_MAX_BUFFER_PERCENT = 30
endif
# Repair hold to 20 ps above zero after global routing in the small build's
# sequencer (see syn/pnr_grt_hold_margin.tcl), and to the default 10 ps after
# clock tree synthesis. Repaired to 10 ps, its input-to-flop path from
# s_job_ttaddr[8] to ttaddr_reg[8] ended 1.9 ps short at the fast corner,
# because detailed routing moved the clock skew between that flop and the
# reference flop of the port delays. With a margin of 13 or 20 ps for both
# repairs, the one after clock tree synthesis stopped at the flow's limit of
# buffers with input-to-flop paths still below zero.
ifeq ($(DESIGN_NAME)-$(BUILD_KIND),mw_seq-small)
export PRE_GLOBAL_ROUTE_TCL = $(MW_ROOT)/syn/pnr_grt_hold_margin.tcl
export MW_GRT_HOLD_MARGIN   = 20
endif
# Place the macros of both buffer banks in facing columns (see
# syn/pnr_macros.tcl). The x buffer bank is built like the y buffer bank, of
# slices of one macro kind with their flops, so it takes the same floorplan
# rather than the flow's macro placer, which failed on the y buffer bank.
ifneq ($(filter mw_ybuf_bank mw_xbuf_bank,$(DESIGN_NAME)),)
export MACRO_PLACEMENT_TCL  = $(MW_ROOT)/syn/pnr_macros.tcl
endif
# Place the sequencer's six table store macros in two facing columns at the
# centre of the core, clear of the ports (see syn/pnr_seq_macros.tcl). The
# flow's macro placer put two of them with their pins to the core edge, where
# the ports also enter, and global routing overflowed in the 2 um channels
# between.
# Repair hold after global routing with 90 ps of hold uncertainty at the
# macro clock pins, 40 ps above the clock's (see syn/pnr_macro_hold.tcl).
# The table store's write data reach the macros from the unit's ports
# through buffers alone, and detailed routing took 25 ps from those paths
# after a repair to 10 ps, so that they ended 15.1 ps short at the fast
# corner. Sign-off keeps the clock's 50 ps.
# The small build's sequencer keeps its table in flops and holds no macro, so
# it takes neither setting.
ifeq ($(DESIGN_NAME)-$(BUILD_KIND),mw_seq-large)
export MACRO_PLACEMENT_TCL  = $(MW_ROOT)/syn/pnr_seq_macros.tcl
export PRE_GLOBAL_ROUTE_TCL = $(MW_ROOT)/syn/pnr_macro_hold.tcl
export POST_GLOBAL_ROUTE_TCL = $(MW_ROOT)/syn/pnr_macro_hold.tcl
export MW_MACRO_HOLD_UNCERTAINTY = 90
endif
endif
