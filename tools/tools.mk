# =============================================================================
# tools.mk : commands of the team's simulation and synthesis tools
# =============================================================================

SIM_RUN      := tools/run_tests.sh
ELAB_CMD     := gatesyn lint --top brg_top --rules chip --no-latches \
                --ours syn/brg_cells.sv --empty-blackboxes \
                --blackbox ICGx1_ASAP7_75t_R -f rtl/brg_top.f
SYNTH_CMD    := tools/synth.sh brg_top
GLS_CMD      := tools/gls.sh $(GLS_NETLIST)
PNR_CMD      := tools/pnr.sh
TOOLS_NEEDED := poppy gatesyn
