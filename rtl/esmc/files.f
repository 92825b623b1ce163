rtl/esmc/sq_esmc_rx.v
rtl/esmc/sq_esmc_state.v
rtl/esmc/sq_esmc_tx.v
rtl/esmc/sq_esmc_build.v
rtl/esmc/sq_esmc.v
