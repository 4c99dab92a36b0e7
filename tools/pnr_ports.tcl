# Port clock alignment

# Give the virtual port clock the latency of this block's own tree, and keep it so at every
# later step. The setting is kept in the design database, so the first step is enough.
align_virtual_clocks -follow
