# Repair hold at the RAM inputs

# Let hold repair buffer every macro input. The macro holds its inputs for 50 ps, so about
# 1,000 data inputs each need more delay than the port buffer gives, which is more buffers
# than the repair adds by default (20% of the cells).
repair_timing -hold -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
