# The unit, its netlist and the folders come from the make include.
export DESIGN_NAME     = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export PLATFORM        = asap7

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_SOURCE_DIR)/syn/atk_fh.sdc

# CORNERS
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM MACROS
export ADDITIONAL_LEFS = $(sort $(wildcard $(PLATFORM_DIR)/lef/fakeram*.lef $(PLATFORM_DIR)/lef/fakeregfile*.lef))
export ADDITIONAL_LIBS = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram*.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile*.lib))
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# FLOOR PLAN AND PLACEMENT
export CORE_UTILIZATION       ?= 50
export PLACE_DENSITY_LB_ADDON ?= 0.20
export TNS_END_PERCENT        = 100

# PINS
# Units alone have up to 29,000 pins, far more than a die of their logic can
# take on one layer each way. Pins take every track of two layers each way, and
# the units with the most pins per area get a larger die.
export IO_PLACER_H     = M4 M6
export IO_PLACER_V     = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
ifneq ($(filter atk_ingress_header atk_key_extract,$(DESIGN_NAME)),)
export CORE_UTILIZATION = 15
endif
ifneq ($(filter atk_port_ingress,$(DESIGN_NAME)),)
export CORE_UTILIZATION = 20
endif
ifneq ($(filter atk_record_writer,$(DESIGN_NAME)),)
export CORE_UTILIZATION = 40
endif

# Units whose area is mostly RAM macros leave wider channels between them.
ifneq ($(filter atk_delay_stats atk_join_bank,$(DESIGN_NAME)),)
export CORE_UTILIZATION = 30
endif

# REGISTER FILE OBSTRUCTION
# The register file views leave the pin layer open in a strip beside their
# pins, where the router put wire that broke spacing to the supply pins.
# macro_obstruction.tcl widens their obstruction to the whole pin layer, as the
# single-port views have it. The delay statistics, the join bank and the packet
# buffer run it, from the hooks named in their blocks below.
#
# The delay statistics hold 204 register files. The macro placer set them in
# clusters with pin edges facing each other across gaps of about 2 um, so our
# own script places them in columns with every pin edge on a channel.
ifneq ($(filter atk_delay_stats,$(DESIGN_NAME)),)
export MACRO_PLACEMENT_TCL = $(PNR_SOURCE_DIR)/syn/pnr/place_macros.tcl
endif

# The join bank keeps the macro placer, with a halo of 4 um to give the pins
# room. Columns of macros left it only one free horizontal layer over the
# array for its wide forwarding logic, and global routing did not close.
# Setup is repaired to 100 ps before routing, because the routed layout lost
# 80 ps against global routing on the inputs into limit_reg, whose hold
# buffers sit on the same nets.
ifneq ($(filter atk_join_bank,$(DESIGN_NAME)),)
export MACRO_PLACEMENT_TCL = $(PNR_SOURCE_DIR)/syn/pnr/macro_obstruction.tcl
export MACRO_PLACE_HALO    = 4 4
export SETUP_SLACK_MARGIN  = 100
endif

# PACKET BUFFER
# At 30 % the buffer's die was 797 um wide, and a clock tree from a pin on its
# edge reached the far registers after 1,006 ps, more than the paths from
# registers to the outputs can spare. The die is therefore smaller and the clock
# enters at its centre. The register file views get an obstruction over their
# whole pin layer, the macros keep clear of the die edge, and the reset pin
# stands beside the output valids it gates.
ifneq ($(filter atk_pkt_buffer,$(DESIGN_NAME)),)
export CORE_UTILIZATION     = 50
export POST_FLOORPLAN_TCL   = $(PNR_SOURCE_DIR)/syn/pnr/macro_obstruction.tcl
export PRE_MACRO_PLACE_TCL  = $(PNR_SOURCE_DIR)/syn/pnr/buffer_macros.tcl
export PRE_IO_PLACEMENT_TCL = $(PNR_SOURCE_DIR)/syn/pnr/buffer_pins.tcl
endif

# SEQUENCER SLOT TABLE
# The macro placer set the slot table's three register files side by side, two
# of them mirrored, and the router left about 500 faults on M4 at the pins of
# the mirrored ones. They are stacked unmirrored by our own script.
ifneq ($(filter atk_sequencer,$(DESIGN_NAME)),)
export MACRO_PLACEMENT_TCL = $(PNR_SOURCE_DIR)/syn/pnr/place_slot_table.tcl
endif

# HOOKS
export PRE_CTS_TCL           = $(PNR_SOURCE_DIR)/syn/pnr/time_resets.tcl
export POST_CTS_TCL          = $(PNR_SOURCE_DIR)/syn/pnr/repair_hold.tcl
export POST_FINAL_REPORT_TCL = $(PNR_SOURCE_DIR)/syn/pnr/signoff_report.tcl
