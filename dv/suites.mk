# =============================================================================
# dv/suites.mk
# cocotb suites run by make test
# =============================================================================
$(eval $(call suite,analyze,tb_analyze,test_analyze,$(CURDIR)/dv/tb/tb_analyze.sv))
# Unit tests of the March engine and the collar
$(eval $(call suite,march_unit,tb_march_unit,unit.test_march_unit,$(CURDIR)/dv/tb/tb_march_unit.sv))
$(eval $(call suite,collar_unit_data,tb_collar_unit,unit.test_collar_unit,$(RTL_DIR)/bgw_collar.sv $(CURDIR)/dv/tb/tb_collar_unit.sv -GGroup=3))
$(eval $(call suite,collar_unit_tag,tb_collar_unit,unit.test_collar_unit,$(RTL_DIR)/bgw_collar.sv $(CURDIR)/dv/tb/tb_collar_unit.sv -GGroup=16 -GWords=2048 -GBits=72 -GDepth=3 -GReadLat=2 -GReadLatMax=2))
$(eval $(call suite,collar_unit_pad,tb_collar_unit,unit.test_collar_unit,$(RTL_DIR)/bgw_collar.sv $(CURDIR)/dv/tb/tb_collar_unit.sv -GGroup=5 -GDepth=2 -GReadLat=1 -GReadLatMax=3))
# Unit smoke tests of the analyzer at both sizes
$(eval $(call suite,analyze_smoke,tb_analyze_unit,unit.test_analyze_smoke,$(CURDIR)/dv/tb/tb_analyze_unit.sv))
$(eval $(call suite,analyze_smoke_small,tb_analyze_unit,unit.test_analyze_smoke,$(CURDIR)/dv/tb/tb_analyze_unit.sv -GRs=2 -GCs=2))
# Unit smoke tests of collection at both sizes
$(eval $(call suite,collect,tb_collect,unit.test_collect_smoke,$(CURDIR)/dv/tb/tb_collect.sv))
$(eval $(call suite,collect_small,tb_collect,unit.test_collect_smoke,$(CURDIR)/dv/tb/tb_collect.sv -GRs=2 -GCs=2))
# Unit tests of the register file and scheduler
$(eval $(call suite,regs_unit,tb_regs_unit,unit.test_regs_unit,$(CURDIR)/dv/tb/tb_regs_unit.sv))
# Proof properties as concurrent assertions under random stimulus
$(eval $(call suite,formal_march,bgw_march_order_check,unit.test_formal_props,$(CURDIR)/formal/bgw_march_order_check.sv))
$(eval $(call suite,formal_signature,bgw_signature_check,unit.test_formal_props,$(CURDIR)/formal/bgw_signature_check.sv))
# Unit tests of the repair unit
$(eval $(call suite,repair_unit,tb_repair_unit,unit.test_repair_unit,$(CURDIR)/dv/tb/bgw_fuse_model.sv $(CURDIR)/dv/tb/tb_repair_unit.sv))
