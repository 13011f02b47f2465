# units laid out by make pnr, and the configuration of each
PNR_UNITS := pbm cfe

PNR_CFG_pbm := FSN_CFG_LARGE
PNR_CFG_cfe := FSN_CFG_LARGE
