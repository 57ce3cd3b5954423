# Layout with laypnr under the stock OpenROAD flow, sign-off timing at the
# slow and fast corners, the report check and equivalence checking with
# eqcheck. Release steps, outside per-landing CI. Included from synth.mk.

PNR_OUT := build/pnr
PNR_THREADS := $(SYN_THREADS)
PNR_WC_LIBS := $(SYN_LIBS)
PNR_BC_LIBS := $(subst _SS_,_FF_,$(SYN_LIBS))
PNR_EQ_WALL := 3600
# 0 lays out and times without eqcheck; the run then fails as not proved
PNR_EQUIV ?= 1
# On four threads the tile's search passed 9 GB, more than a job may take
# on the build machine, so it runs on one thread under a cap.
PNR_EQ_THREADS := 1
PNR_EQ_MEMORY := 8
PNR_EQ_CLOCK := i_clk
# The router pair was proved from any power-up state, with no reset named.
# The tile's search found no pairing of its registers that way, so its job
# starts from the synchronous reset, active low and held for two ticks.
PNR_EQ_RESET :=
PNR_EQ_RESET_CYCLES := 2
# Units kept apart through synthesis and layout, each proved alone
PNR_EQ_UNITS :=
PNR_EQ_UNIT_WALL := 1200
PNR_EQ_UNIT_WALLS :=
# Kept modules inside a unit (UNIT:PART), each proved alone
PNR_EQ_PARTS :=

PNR_ENV = PNR_THREADS='$(PNR_THREADS)' PNR_WC_LIBS='$(PNR_WC_LIBS)' \
	PNR_BC_LIBS='$(PNR_BC_LIBS)' PNR_SDC='$(SYN_SDC)' PNR_REF_LIBS='$(SYN_LIBS)' \
	PNR_EQ_WALL='$(PNR_EQ_WALL)' PNR_EQ_THREADS='$(PNR_EQ_THREADS)' \
	PNR_EQ_MEMORY='$(PNR_EQ_MEMORY)' PNR_EQ_CLOCK='$(PNR_EQ_CLOCK)' \
	PNR_EQ_RESET='$(PNR_EQ_RESET)' PNR_EQ_RESET_CYCLES='$(PNR_EQ_RESET_CYCLES)' \
	PNR_EQUIV='$(PNR_EQUIV)' PNR_EQ_UNITS='$(PNR_EQ_UNITS)' PNR_EQ_UNIT_WALL='$(PNR_EQ_UNIT_WALL)' \
	PNR_EQ_UNIT_WALLS='$(PNR_EQ_UNIT_WALLS)' PNR_EQ_PARTS='$(PNR_EQ_PARTS)'

# pnr_run: layout name, top, synthesis folder, file list, parameters
pnr_run = $(PNR_ENV) PNR_FILELIST='$(4)' PNR_PARAMS='$(5)' \
	nice -n 5 tools/pnr_run.sh $(1) $(2) $(3) $(PNR_OUT)/$(1)

.PHONY: pnr pnr-tile pnr-mesh2 pnr-routers

pnr-tile pnr-routers: SYN_STAGES := 1
pnr-tile: PNR_EQ_RESET := i_rst_n
PNR_TILE_UNITS := cz_cfg_rx cz_reach cz_rtr cz_ni cz_agent cz_home cz_mem
# The home as one check ran out of memory at 8 GB after 35 minutes, so its
# parts stay apart as well and are proved one by one
PNR_HOME_PARTS := cz_home_resp cz_home_pipe cz_home_trk cz_home_lbuf cz_home_amo cz_home_seq cz_home_tx
pnr-tile: SYN_KEEP := $(PNR_TILE_UNITS) $(PNR_HOME_PARTS)
pnr-tile: PNR_EQ_UNITS := $(PNR_TILE_UNITS)
pnr-tile: PNR_EQ_PARTS := $(addprefix cz_home:,$(PNR_HOME_PARTS))
# Another layout may share the build machine, so the tile's checks take 7 GB
pnr-tile: PNR_EQ_MEMORY := 7
pnr-tile: PNR_EQ_UNIT_WALLS := cz_home_trk:2400

# Memory bridge tile with its RAM macros
pnr-tile:
	@SYN_PARAMS='$(SYN_PARAMS_cz_tile)' $(SYN_RUN) cz_tile syn/cz_tile.f $(SYN_OUT)/cz_tile
	@$(SYN_ENV) $(call pnr_run,tile,cz_tile,$(SYN_OUT)/cz_tile,syn/cz_tile.f,$(SYN_PARAMS_cz_tile))

# 2 by 2 mesh with a 1,024-entry directory per slice, by hierarchy: each
# kind of tile as a block, then the mesh top with the tiles as macros.
# MESH2_STEPS runs some steps of tools/pnr_mesh2.sh alone.
MESH2_PARAMS := K=2 DIR_SETS=64
MESH2_SYN := $(SYN_OUT)/cz_mesh2_hier
MESH2_KINDS := bridge:IS_BRIDGE=1,IS_IO=0,IS_SOCK=0 bridge_io:IS_BRIDGE=1,IS_IO=1,IS_SOCK=0 \
	bridge_sock:IS_BRIDGE=1,IS_IO=0,IS_SOCK=1
MESH2_STEPS ?=
pnr-mesh2: PNR_EQ_RESET := i_rst_n
# The flat tiles gave no answer, so each kind keeps its units through
# synthesis and layout and is proved one unit at a time, as pnr-tile is.
# A unit of MESH2_KIND_UNITS (PARAM=VALUE:MODULE) is kept only in the kinds
# with that parameter value, because gatesyn refuses to keep a module that
# is not built.
MESH2_UNITS := cz_cfg_rx cz_reach cz_rtr cz_ni cz_agent cz_home cz_mem
MESH2_KIND_UNITS := IS_IO=1:cz_iop IS_SOCK=1:cz_sock
# The home is split as in pnr-tile. The multi-socket bridge ran out of
# 8 GB as one unit, so it is split into its link, proxy agent and proxy
# home, and the proxy home's cz_home into the home's parts and the three
# modules that only a proxy home builds. A kind keeps the parts of every
# unit that it keeps (pnr_mesh2.sh).
MESH2_PROXY_PARTS := cz_home_proxy_link cz_home_proxy_giveup cz_home_proxy_ctl
pnr-mesh2: PNR_EQ_PARTS := $(addprefix cz_home:,$(PNR_HOME_PARTS)) \
	cz_sock:cz_sock_link cz_sock:cz_sock_agent cz_sock:cz_sock_home cz_sock_home:cz_home \
	$(addprefix cz_sock_home/cz_home:,$(MESH2_PROXY_PARTS))
pnr-mesh2: PNR_EQ_MEMORY := 7
# On the synthesis netlists of the mesh tiles the pipeline of the slice
# home and that of the proxy home were each proved in about 1,100 s, most
# of it on the acknowledgement counts of cycle 5, so they get twice that.
# The tracker file of a slice home (K = 8) was proved alone in 860 s at
# 5.1 GB, once it built only the trackers it uses.
pnr-mesh2: PNR_EQ_UNIT_WALLS := cz_home_pipe:2400 cz_home_trk:2400

pnr-mesh2:
	@$(SYN_ENV) $(PNR_ENV) MESH2_PARAMS='$(MESH2_PARAMS)' MESH2_KINDS='$(MESH2_KINDS)' \
	  MESH2_UNITS='$(MESH2_UNITS)' MESH2_KIND_UNITS='$(MESH2_KIND_UNITS)' \
	  nice -n 5 tools/pnr_mesh2.sh $(MESH2_SYN) $(PNR_OUT) $(MESH2_STEPS)

# Both designs, the router pair and the netlist test of the mesh; one that
# fails does not stop the others
pnr:
	@passed=0; failed=0; \
	for design in pnr-tile pnr-mesh2 pnr-routers gls; do \
	  if $(MAKE) --no-print-directory $$design; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); fi; \
	done; \
	echo "pnr: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

# One tile's router pair
pnr-routers:
	@$(SYN_RUN) cz_syn_routers syn/cz_syn_routers.f $(SYN_OUT)/cz_syn_routers $(SYN_ROUTER_FLOPS)
	@$(call pnr_run,routers,cz_syn_routers,$(SYN_OUT)/cz_syn_routers,syn/cz_syn_routers.f,)
