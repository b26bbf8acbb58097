# =============================================================================
# dv/equiv/reg_port.mk
# Register files proved equal to their earlier revision
# =============================================================================

# The revision before the register files shared one APB and TAP port
REG_PORT_BASE ?= 2c7e9f8d37f67eb0773de1085559aca974d311de

# proof name | register file
REG_PORT_PROOFS := bisr:bgw_regs lbist:bgw_lb_regs

.PHONY: prove-reg-port $(foreach p,$(REG_PORT_PROOFS),prove-reg-port-$(word 1,$(subst :, ,$(p))))

prove-reg-port: $(foreach p,$(REG_PORT_PROOFS),prove-reg-port-$(word 1,$(subst :, ,$(p))))

# The gold copy is the current RTL with the register file of the base
# revision, so a later change to a package or the scheduler is in both sides
define reg_port_proof
prove-reg-port-$(1):
	rm -rf $(BUILD)/reg_port_$(1)
	mkdir -p $(BUILD)/reg_port_$(1)
	cp -r rtl $(BUILD)/reg_port_$(1)/gold
	cp -r rtl $(BUILD)/reg_port_$(1)/gate
	git show $(REG_PORT_BASE):rtl/$(2).sv > $(BUILD)/reg_port_$(1)/gold/$(2).sv
	cd $(BUILD)/reg_port_$(1) && TMPDIR=/tmp eqy -f -j 2 $(CURDIR)/dv/equiv/reg_port_$(1).eqy
endef

$(foreach p,$(REG_PORT_PROOFS),$(eval $(call reg_port_proof,$(word 1,$(subst :, ,$(p))),$(word 2,$(subst :, ,$(p))))))
