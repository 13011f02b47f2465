# units laid out by make pnr, and the configuration of each
PNR_UNITS := pbm cfe zs pa axi bary

PNR_CFG_pbm := FSN_CFG_LARGE
PNR_CFG_cfe := FSN_CFG_LARGE

# The depth unit is far past 40,000 cells in the large build and below it in the
# small one.
PNR_CFG_zs := FSN_CFG_SMALL

# Primitive assembly takes no field of the configuration, so it has the same
# size in every build and is laid out whole, past 40,000 cells.
PNR_CFG_pa := FSN_CFG_LARGE

# The AXI master reads only the AXI request counts, which are the same in both
# builds.
PNR_CFG_axi := FSN_CFG_LARGE

# The barycentric unit reads only the lane count, which is already one in the
# small build, so it is laid out whole there.
PNR_CFG_bary := FSN_CFG_SMALL

# The clipper, setup, the rasterizer and the colour back end stay past 40,000
# cells at every configuration, and are laid out at the reduced one.
PNR_UNITS += clip setup rast cbe
PNR_CFG_clip := FSN_CFG_REDUCED
PNR_CFG_setup := FSN_CFG_REDUCED
PNR_CFG_rast := FSN_CFG_REDUCED
PNR_CFG_cbe := FSN_CFG_REDUCED
