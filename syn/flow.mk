SYN_BUILD ?= $(abspath $(or $(BUILD),build))/syn
SYN_CORES ?= 2
PNR_STAGE ?= finish

ORFS = $(MAKE) --no-print-directory -C $(or $(FLOW_HOME),$(error FLOW_HOME is not set)) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(SYN_BUILD) NUM_CORES=$(SYN_CORES) SYN_MODEL_BLOCKS=cn_pe
syn_results = $(SYN_BUILD)/results/asap7/$(1)/base
syn_netlist = $(call syn_results,$(1))/1_2_yosys.v
syn_report = syn/check_synth.sh $(SYN_BUILD)/reports/asap7 $(1)

# FILE LISTS
# Packages first, then interfaces, then modules. Checkers and bind files are
# left out because the flow reads the RTL without assertions.
SYN_PACKAGES := rtl/common/cn_pkg.sv rtl/dma/cn_dma_pkg.sv rtl/ppu/cn_ppu_pkg.sv
SYN_INTERFACES = $(sort $(wildcard rtl/*/*_if.sv))
syn_modules = $(filter-out %_pkg.sv %_if.sv %_checker.sv %_bind.sv,$(sort $(wildcard $(addsuffix /*.sv,$(1)))))
syn_files = $(abspath $(SYN_PACKAGES) $(SYN_INTERFACES) $(call syn_modules,rtl/common $(1)))

SYN_TOP_FILES = $(call syn_files,$(filter-out rtl/common,$(patsubst %/,%,$(wildcard rtl/*/))))

# UNITS
# A unit is synthesized as its own top from its folder and rtl/common.
SYN_UNITS := cn_node cn_dma cn_glb cn_glb_fabric cn_wnoc cn_inoc cn_pnoc cn_noc_router cn_cluster cn_pe cn_mac \
	cn_ppu cn_cmd cn_csr
unit_dirs = $(patsubst %/,%,$(dir $(wildcard rtl/*/$(1).sv))) $(if $(filter cn_cluster cn_pe,$(1)),rtl/mac)
unit_files = $(if $(filter cn_node,$(1)),$(SYN_TOP_FILES),$(call syn_files,$(call unit_dirs,$(1))))

# The front end gives every instance its own module, so the PEs are
# synthesized once as cn_pe and linked in as a timing model. A black box has no
# area for the size threshold, so these runs keep every module.
SYN_PE_BLOCK = SYNTH_BLACKBOXES=cn_pe SYN_BLOCK_DIRS=$(call syn_results,cn_pe) SYNTH_MINIMUM_KEEP_SIZE= \
	SYNTH_CANONICALIZE_TCL=$(CURDIR)/syn/pe_block.tcl
unit_blocks = $(if $(filter cn_cluster cn_node,$(1)),$(SYN_PE_BLOCK))

# The flat cluster run synthesizes the cluster as above but times it with the
# PE netlists linked in, because the PE model charges no input transition.
SYN_PE_NETLIST = SYNTH_BLACKBOXES=cn_pe SYN_BLOCK_NETLISTS=$(call syn_netlist,cn_pe) SYNTH_MINIMUM_KEEP_SIZE= \
	SYNTH_CANONICALIZE_TCL=$(CURDIR)/syn/pe_block.tcl
orfs_cluster_flat = $(ORFS) DESIGN_NAME=cn_cluster DESIGN_NICKNAME=cn_cluster_flat $(SYN_PE_NETLIST) \
	VERILOG_FILES='$(call unit_files,cn_cluster)'

# The GLB link run puts the fabric and the eight slices under one top
# (syn/cn_glb_link.sv), so the paths between them are timed whole rather than
# against the port delays of two separate runs. It keeps every module, so
# that the timing step can tell the fabric's registers from the slices' and
# list the worst path across the link in each direction.
orfs_glb_link = $(ORFS) DESIGN_NAME=cn_glb_link DESIGN_NICKNAME=cn_glb_link SYNTH_MINIMUM_KEEP_SIZE= \
	SYN_LINK_SIDES='u_fabric g_node' VERILOG_FILES='$(call syn_files,rtl/glb) $(abspath syn/cn_glb_link.sv)'

# BUILDS
SYN_LAYOUT_SIZES := MESH_ROWS=1 MESH_COLS=2 PES=2 IACT_DEPTH=8 WGT_DEPTH=8 PSUM_DEPTH=4 DRAIN_DEPTH=2 \
	PPU_LANE_WORDS=1 ROB_SLOTS=8 ROB_ORDER_DEPTH=8 WRITE_BURSTS=8
SYN_LAYOUT_PARAMS := $(subst =, ,$(SYN_LAYOUT_SIZES))

# A unit layout takes the sizes of the 1 x 2 build for the parameters listed
# here, and is synthesized apart from the shipped unit as UNIT_1x2. NODES is
# derived inside cn_top, so it is given to the unit runs separately.
SYN_UNIT_LAYOUT_SIZES := $(SYN_LAYOUT_SIZES) NODES=2
LAYOUT_KEYS_cn_pe := IACT_DEPTH WGT_DEPTH PSUM_DEPTH
LAYOUT_KEYS_cn_cmd := NODES MESH_ROWS MESH_COLS
LAYOUT_KEYS_cn_dma := ROB_SLOTS ROB_ORDER_DEPTH WRITE_BURSTS
LAYOUT_KEYS_cn_glb_fabric := NODES
LAYOUT_KEYS_cn_wnoc := MESH_ROWS MESH_COLS
LAYOUT_KEYS_cn_inoc := MESH_ROWS MESH_COLS
LAYOUT_KEYS_cn_pnoc := MESH_ROWS MESH_COLS
unit_layout_params = $(subst =, ,$(filter $(addsuffix =%,$(LAYOUT_KEYS_$(1))),$(SYN_UNIT_LAYOUT_SIZES)))
pnr_nickname = $(if $(LAYOUT_KEYS_$(1)),$(1)_1x2,$(1))

orfs_layout = $(ORFS) DESIGN_NAME=cn_top DESIGN_NICKNAME=cn_top_1x2 \
	VERILOG_TOP_PARAMS='$(SYN_LAYOUT_PARAMS)' VERILOG_FILES='$(SYN_TOP_FILES)'
orfs_unit = $(ORFS) DESIGN_NAME=$(1) DESIGN_NICKNAME=$(1) $(call unit_blocks,$(1)) \
	VERILOG_FILES='$(call unit_files,$(1))'
orfs_pnr_unit = $(ORFS) DESIGN_NAME=$(1) DESIGN_NICKNAME=$(call pnr_nickname,$(1)) $(call unit_blocks,$(1)) \
	$(if $(LAYOUT_KEYS_$(1)),VERILOG_TOP_PARAMS='$(call unit_layout_params,$(1))') VERILOG_FILES='$(call unit_files,$(1))'

# Early timing of the synthesized netlist at the slow corner
syn_sta = RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=1_3_sta run
syn_signoff = RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl RUN_LOG_NAME_STEM=7_signoff run

.PHONY: synth synth-layout synth-cn_cluster-flat synth-glb-link pnr pnr-layout syn-clean
.PHONY: $(addprefix synth-,$(SYN_UNITS)) $(addprefix pnr-,$(SYN_UNITS))

# SYNTHESIS
# The instance is too large to synthesize flat, so its repeated parts are
# synthesized once: cn_pe, then one mesh node with the PEs linked in as a
# timing model, then the units outside the mesh. Node 0 stands for all eight,
# because the nodes differ only in constants that depend on NODE
# (configuration addresses and route matches). Every run is timed on its own
# against the port delays of the SDC, and the instance figures are the runs
# times their instance counts.
SYN_INSTANCE := cn_node:8 cn_dma:1 cn_glb_fabric:1 cn_cmd:1 cn_csr:1

synth:
	status=0; \
	for run in $(SYN_INSTANCE); do $(MAKE) --no-print-directory synth-$${run%%:*} || status=1; done; \
	$(call syn_report,$(SYN_INSTANCE)) && exit $$status

synth-cn_cluster synth-cn_node: synth-cn_pe

$(addprefix synth-,$(SYN_UNITS)): synth-%:
	$(call orfs_unit,$*) $(call syn_netlist,$*)
	$(call orfs_unit,$*) $(syn_sta)
	$(call syn_report,$*)

synth-cn_cluster-flat: synth-cn_pe
	$(orfs_cluster_flat) $(call syn_netlist,cn_cluster_flat)
	$(orfs_cluster_flat) $(syn_sta)
	$(call syn_report,cn_cluster_flat)

synth-glb-link:
	$(orfs_glb_link) $(call syn_netlist,cn_glb_link)
	$(orfs_glb_link) $(syn_sta)
	$(call syn_report,cn_glb_link)

synth-layout:
	$(orfs_layout) $(call syn_netlist,cn_top_1x2)
	$(orfs_layout) $(syn_sta)
	$(call syn_report,cn_top_1x2)

# LAYOUT
# The two-cluster build at reduced sizes goes first, then the units listed in
# PNR_UNITS, one at a time. Every build is attempted and the target fails if
# any of them does. PNR_STAGE=grt stops a build after global routing, and its
# sign-off step then reports the global-route timing and fails.
PNR_UNITS ?= cn_noc_router cn_csr cn_glb cn_pe cn_cmd

# Routing 60,000 ASAP7 cells takes 18 GB, so a larger netlist stops after
# global routing and is signed off on its global routes: timing at both
# corners with global-route parasitics, utilization and routing overflow.
PNR_MAX_CELLS ?= 60000

# $(call pnr_build,flow command,nickname)
define pnr_build
	@cells=$$(awk '$$1 == "cells" { print $$2 }' $(SYN_BUILD)/reports/asap7/$(2)/base/synth_sta.rpt); \
	if [ -z "$$cells" ]; then echo "FAIL pnr $(2): no cell count after synthesis"; exit 1; fi; \
	if [ "$$cells" -gt $(PNR_MAX_CELLS) ]; then \
	  echo "pnr $(2): $$cells cells, over the $(PNR_MAX_CELLS)-cell limit of detailed routing, stopping after global route"; \
	  stage=grt; scope=global; \
	else \
	  stage=$(PNR_STAGE); scope=detailed; \
	fi; \
	$(1) $$stage && $(1) PNR_SIGNOFF_SCOPE=$$scope $(syn_signoff)
endef

pnr:
	status=0; \
	$(MAKE) --no-print-directory pnr-layout || status=1; \
	for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr-$$unit || status=1; done; \
	exit $$status

pnr-layout:
	$(orfs_layout) $(call syn_netlist,cn_top_1x2)
	$(orfs_layout) $(syn_sta)
	$(call pnr_build,$(orfs_layout),cn_top_1x2)

$(addprefix pnr-,$(SYN_UNITS)): pnr-%:
	$(call orfs_pnr_unit,$*) $(call syn_netlist,$(call pnr_nickname,$*))
	$(call orfs_pnr_unit,$*) $(syn_sta)
	$(call pnr_build,$(call orfs_pnr_unit,$*),$(call pnr_nickname,$*))

syn-clean:
	rm -rf $(SYN_BUILD)
