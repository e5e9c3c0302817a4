# Router set-up of the stock flow

# Keep the virtual port clock at the arrival of the clock tree
# The flow variable PNR_ALIGN_VIRTUAL_CLOCKS=1 was not applied by the stock
# scripts, so the command is given here, once, and kept in the database.
align_virtual_clocks -follow
