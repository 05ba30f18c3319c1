# Layout settings of the DMA

# Place the buffer macros in spines with their pin edges between the M5 straps
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))pnp_dma_macros.tcl
