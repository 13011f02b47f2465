# units laid out by make pnr, and the configuration of each
PNR_UNITS := pbm cfe zs pa axi bary tsched qord wout bin

PNR_CFG_pbm := FSN_CFG_LARGE

# The front end is past 40,000 cells at every configuration (46,557 large, 42,422
# small and 40,142 reduced), so it is laid out at the smallest.
PNR_CFG_cfe := FSN_CFG_REDUCED

# The barycentric unit reads only the lane count, which is already one in the
# small build, so it is laid out whole there.
PNR_CFG_bary := FSN_CFG_SMALL

# These units stay past 40,000 cells in the small build and are laid out at the
# reduced configuration, which no build uses.
PNR_CFG_tsched := FSN_CFG_REDUCED
PNR_CFG_qord := FSN_CFG_REDUCED
PNR_CFG_wout := FSN_CFG_REDUCED
PNR_CFG_bin := FSN_CFG_REDUCED

# The depth unit is 40,031 cells in the small build, and 16 tags take it below
# 40,000.
PNR_CFG_zs := FSN_CFG_REDUCED

# Primitive assembly takes no field of the configuration, so it has the same
# size in every build and is laid out whole, past 40,000 cells.
PNR_CFG_pa := FSN_CFG_LARGE

# The AXI master reads only the AXI request counts, which are the same in both
# builds.
PNR_CFG_axi := FSN_CFG_LARGE

# The clipper, setup, the rasterizer and the colour back end stay past 40,000
# cells at every configuration, and are laid out at the reduced one.
PNR_UNITS += clip setup rast cbe
PNR_CFG_clip := FSN_CFG_REDUCED
PNR_CFG_setup := FSN_CFG_REDUCED
PNR_CFG_rast := FSN_CFG_REDUCED
PNR_CFG_cbe := FSN_CFG_REDUCED
