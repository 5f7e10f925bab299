# ============================================================================
# config.mk : OpenROAD-flow-scripts setup of one Nootka-MC block
# ============================================================================

# ---------------------------------------------------------------- block
# NK_UNIT names the block, nk_$(NK_UNIT). A tile unit without a file list of
# its own is read from the tile's list, which holds every tile source.
NK_UNIT  ?= axi
NK_ROOT  ?= $(abspath $(dir $(DESIGN_CONFIG))..)
NK_FLIST ?= $(if $(wildcard $(NK_ROOT)/rtl/nk_$(NK_UNIT).f),rtl/nk_$(NK_UNIT).f,rtl/nk_tile.f)

ifeq ($(wildcard $(NK_ROOT)/$(NK_FLIST)),)
$(error config.mk: file list $(NK_FLIST) not found)
endif

export PLATFORM        = asap7
export DESIGN_NAME     = nk_$(NK_UNIT)
export DESIGN_NICKNAME = nk_$(NK_UNIT)
export SDC_FILE        = $(NK_ROOT)/syn/nk.sdc

# The flow reads a copy of nk.sdc, which finds the port budgets through these.
export NK_SYN_DIR      = $(NK_ROOT)/syn
export NK_BUDGET      ?=

# ---------------------------------------------------------------- sources
# A file list holds source lines, +incdir+ lines and nested -f lines. The flow
# expands every variable once without arguments, hence the guard on $(1).
nk_flist = $(if $(1),$(foreach word,$(shell sed -e 's|//.*||' -e 's|^-f  *|-f:|' $(NK_ROOT)/$(1)), \
             $(if $(filter -f:%,$(word)),$(call nk_flist,$(patsubst -f:%,%,$(word))),$(word))))

NK_FLIST_WORDS := $(call nk_flist,$(NK_FLIST))

export VERILOG_FILES        = $(addprefix $(NK_ROOT)/,$(filter-out +%,$(NK_FLIST_WORDS)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(NK_ROOT)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(NK_FLIST_WORDS))))
export VERILOG_DEFINES      = -DNK_ASAP7

# ---------------------------------------------------------------- synthesis
export SYNTH_HDL_FRONTEND     = slang
export SYNTH_ARGS             = -noabc
export ADDER_MAP_FILE         =
export SYNTH_CANONICALIZE_TCL = $(NK_ROOT)/syn/canonicalize.tcl

# ABC mapping script, area or speed, chosen per run on the make command line
# (make synth-axi NK_MAP=speed). The default is area because the speed script
# ran past 40 minutes on nk_axi alone. Setup slack after synthesis is
# pessimistic with it. Each script keeps its own results folder.
NK_MAP ?= area

ifeq ($(filter area speed,$(NK_MAP)),)
$(error config.mk: NK_MAP is area or speed, not $(NK_MAP))
endif

export ABC_AREA     = $(if $(filter area,$(NK_MAP)),1,0)
export FLOW_VARIANT = $(NK_MAP)

# ---------------------------------------------------------------- hierarchy
# A unit netlist is flat. Its module table comes from a second, hierarchical
# mapping of the same sources (NK_MODULES=1) in which a module under 2,000
# NAND2 equivalents is counted in its parent. ABC maps each kept module on its
# own there, so the table adds up to more cells than the flat netlist.
NK_KEEP_SIZE = 2000

ifeq ($(NK_MODULES),1)
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = $(NK_KEEP_SIZE)
export FLOW_VARIANT            = $(NK_MAP)_modules
endif

# ---------------------------------------------------------------- corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ---------------------------------------------------------------- macros
# Every geometry that rtl/common/nk_macro_sp.v and nk_macro_1r1w.v can pick.
NK_MACROS = fakeram7_2048x39 \
            fakeram7_256x256 \
            fakeram7_128x64 \
            fakeram7_64x256 \
            fakeram_256x128 \
            fakeram_256x64 \
            fakeregfile_128x64 \
            fakeregfile_64x64 \
            fakeregfile_32x46

NK_PLATFORM_DIR = $(FLOW_HOME)/platforms/asap7

export ADDITIONAL_LEFS  = $(foreach macro,$(NK_MACROS),$(NK_PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(NK_MACROS),$(NK_PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# ---------------------------------------------------------------- floorplan
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60

# The tile units have thousands of ports on a die of about 150 um, more than
# pins two tracks apart fit around it, so their pins are one track apart.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Tile memory carries sixteen 2048x39 macros, so its floorplan is set by them.
ifeq ($(NK_UNIT),smem)
export CORE_UTILIZATION = 30
endif

# ---------------------------------------------------------------- black boxes
# The tile and the cluster are synthesized as the glue between blocks that
# have their own netlists (syn.mk), so that no run maps a whole tile.
ifeq ($(NK_UNIT),tile)
export SYNTH_BLACKBOXES = nk_core nk_vseq nk_lane nk_xlane nk_vlsu nk_smem nk_ni nk_rtr
endif
ifeq ($(NK_UNIT),cluster)
export SYNTH_BLACKBOXES = nk_tile nk_axi nk_part nk_lhm
endif
