# LAYOUT FLOW RULES
# Read after the stock flow's Makefile. Its floorplan and global route steps write 2_1_floorplan.sdc
# and 5_1_grt.sdc beside their databases, and the steps after them read those files, but the
# Makefile has no rule that makes either file, so a run from an empty folder stopped before
# placement with "No rule to make target". These rules say which step writes each file.
$(RESULTS_DIR)/2_1_floorplan.sdc: $(RESULTS_DIR)/2_1_floorplan.odb
$(RESULTS_DIR)/5_1_grt.sdc: $(RESULTS_DIR)/5_1_grt.odb
