# =============================================================================
# dv/equiv/reg_port.mk
# Register files proved equal to their earlier revision
# =============================================================================

# The revision that moved both register files onto one APB and TAP port, and
# the revision before it
REG_PORT_REV  ?= 9a439d60d7331dda9d6d490f1a8cf73f4d805a9c
REG_PORT_BASE ?= 2c7e9f8d37f67eb0773de1085559aca974d311de

# proof name | register file
REG_PORT_PROOFS := bisr:bgw_regs lbist:bgw_lb_regs

.PHONY: prove-reg-port $(foreach p,$(REG_PORT_PROOFS),prove-reg-port-$(word 1,$(subst :, ,$(p))))

prove-reg-port: $(foreach p,$(REG_PORT_PROOFS),prove-reg-port-$(word 1,$(subst :, ,$(p))))

# Both sides are read from their commits, so the proof stays the same when
# the register files change later
define reg_port_proof
prove-reg-port-$(1):
	rm -rf $(BUILD)/reg_port_$(1)
	mkdir -p $(BUILD)/reg_port_$(1)/gold $(BUILD)/reg_port_$(1)/gate
	git archive $(REG_PORT_BASE) rtl | tar -x --strip-components=1 -C $(BUILD)/reg_port_$(1)/gold
	git archive $(REG_PORT_REV) rtl | tar -x --strip-components=1 -C $(BUILD)/reg_port_$(1)/gate
	cd $(BUILD)/reg_port_$(1) && TMPDIR=/tmp eqy -f -j 2 $(CURDIR)/dv/equiv/reg_port_$(1).eqy
endef

$(foreach p,$(REG_PORT_PROOFS),$(eval $(call reg_port_proof,$(word 1,$(subst :, ,$(p))),$(word 2,$(subst :, ,$(p))))))
