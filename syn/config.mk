export PLATFORM = asap7
# DKT_UNIT names the module that make pnr lays out
DKT_UNIT ?= dkt_top
export DESIGN_NAME = $(DKT_UNIT)
export DESIGN_NICKNAME = $(DKT_UNIT)

DKT_ROOT := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# sources in the order of rtl/dkt_top.f, nested lists expanded, then the macro ports
DKT_EXPAND = expand() { while read -r word path; do case "$$word" in \
  -f) expand < "$$path" ;; +incdir+*|//*|'\#'*|"") ;; *) echo "$(DKT_ROOT)/$$word" ;; esac; done; }; \
  cd $(DKT_ROOT) && expand < rtl/dkt_top.f
export VERILOG_FILES := $(shell $(DKT_EXPAND)) $(DKT_ROOT)/syn/fakeram_models.sv
export VERILOG_INCLUDE_DIRS = $(DKT_ROOT)/rtl/lib
# DKT_DEFINES=-DDKT_SMALL selects the reduced sizes of make pnr
DKT_DEFINES ?=
export VERILOG_DEFINES = -DDKT_ASAP7_MACROS $(DKT_DEFINES)
export SDC_FILE = $(DKT_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_CANONICALIZE_TCL = $(DKT_ROOT)/syn/keep_units.tcl
export ADDER_MAP_FILE :=

# The speed script of ABC runs for over 20 minutes on dkt_ctx alone, and dkt_l1 is several
# times larger, so the full design is mapped with the area script.
export ABC_AREA = 1

# dkt_ram_sp builds every array above 4096 bits from these
DKT_MACROS = fakeram7_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(DKT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(DKT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export CORE_UTILIZATION = 40
# A unit laid out alone has up to about 2,100 port bits, more than the edge of its core holds,
# so the die is widened by a margin that carries only pins.
export CORE_MARGIN = 10
export PLACE_DENSITY = 0.55

# Hold is repaired on estimated wires, and routed wires at the fast corner come out a few ps short
# of that (0.3 ps in dkt_sdn_relookup, 5.2 ps in dkt_walk, 0.2 ps in dkt_l2_collect, 3.4 ps in
# dkt_sdn, 5.3 ps in dkt_ctx, 3.5 ps in dkt_l2_front, 2.8 ps in dkt_l1_slice, 2.4 ps in
# dkt_wsched), so the repair aims above zero. A wide margin makes the resizer run out of hold
# buffers in clock tree synthesis on units whose inputs reach flops directly (at 20 ps in
# dkt_sdn_relookup, 10 ps in dkt_l2_probe, 5 ps in dkt_sdn), so only the units that missed get
# 10 ps, and dkt_sdn and dkt_l2_front get twice the default share of buffers.
export HOLD_SLACK_MARGIN = $(if $(filter dkt_walk dkt_l2_collect dkt_ctx dkt_sdn dkt_l2_front dkt_l1_slice dkt_wsched,$(DKT_UNIT)),10,2)
ifneq ($(filter dkt_sdn dkt_l2_front,$(DKT_UNIT)),)
export PRE_CTS_TCL = $(DKT_ROOT)/syn/cts_buffers.tcl
export DKT_MAX_BUFFER_PERCENT = 40
endif
