# ============================================================================
# formal.mk : SymbiYosys proofs
# ============================================================================

SBY            ?= sby
FORMAL_DIR     = $(BUILD)/formal
# A proof that runs out of time fails. acq_issue took 754 s beside other
# runs, so the limit leaves it twice that.
FORMAL_TIMEOUT ?= 1500

# name, .sby file and task of every proof
FORMAL_PROOFS := fifo_d2:formal/fifo/fifo.sby:prove_d2 \
                 fifo_d3:formal/fifo/fifo.sby:prove_d3 \
                 header:formal/header/header.sby: \
                 acq_issue:formal/acq/acq.sby: \
                 outbuf_stream:formal/outbuf/outbuf.sby:stream \
                 outbuf_pages:formal/outbuf/outbuf.sby:pages \
                 outbuf_frames:formal/outbuf/outbuf.sby:frames \
                 cic_order:formal/cic/cic.sby:order \
                 cic_bounds:formal/cic/cic.sby:bounds

# Reduced configurations are derived from the shared definitions, so that
# they follow every change there.
FORMAL_REDUCED = $(FORMAL_DIR)/reduced
FORMAL_DEFS    := rtl/common/sir_defs.vh

.PHONY: formal formal-reduced

formal-reduced:
	rm -rf $(FORMAL_REDUCED)
	mkdir -p $(FORMAL_REDUCED)/ob4 $(FORMAL_REDUCED)/nc4
	sed -e 's/\(SIR_NCAR *= *\)16;/\12;/' -e 's/\(SIR_OB_BEATS *= *\)2048;/\18;/' -e 's/\(SIR_OB_PAGE *= *\)32; /\12; /' \
	  -e 's/\(SIR_OB_PAGES *= *\)64;/\14;/' $(FORMAL_DEFS) > $(FORMAL_REDUCED)/ob4/sir_defs.vh
	sed -e 's/\(SIR_NCAR *= *\)16;/\14;/' -e 's/\(SIR_CAR_W *= *\)4;/\12;/' \
	  -e 's/\(SIR_TAG_GEN_LSB *= *\)4;/\12;/' -e 's/\(SIR_TAG_SAT *= *\)6;/\14;/' \
	  -e 's/\(SIR_TAG_RETUNE *= *\)7;/\15;/' -e 's/\(SIR_TAG_ONTIME *= *\)8;/\16;/' \
	  -e 's/\(SIR_TAG_FIRST *= *\)9;/\17;/' -e 's/\(SIR_TAG_SEQ_LSB *= *\)10;/\18;/' \
	  -e 's/\(SIR_TAG_EQLAT *= *\)22;/\120;/' -e 's/\(SIR_TAG_EQRANGE *= *\)23;/\121;/' \
	  -e 's/\(SIR_TAG_W *= *\)24;/\122;/' $(FORMAL_DEFS) > $(FORMAL_REDUCED)/nc4/sir_defs.vh
	@for check in "ob4 SIR_NCAR *= 2;" "ob4 SIR_OB_PAGES *= 4;" "ob4 SIR_OB_PAGE *= 2;" \
	    "nc4 SIR_CAR_W *= 2;" "nc4 SIR_TAG_SEQ_LSB = 8;" "nc4 SIR_TAG_EQLAT *= 20;" \
	    "nc4 SIR_TAG_EQRANGE *= 21;" "nc4 SIR_TAG_W *= 22;"; do \
	  grep -q "$${check#* }" $(FORMAL_REDUCED)/$${check%% *}/sir_defs.vh || \
	    { echo "formal: reduction $${check%% *} no longer applies to $(FORMAL_DEFS)"; exit 1; }; \
	done

# An undecided, timed-out or erroring proof counts as failed. Proofs run in
# parallel under make -j, and the summary reads their verdict files.
FORMAL_NAMES := $(foreach p,$(FORMAL_PROOFS),$(firstword $(subst :, ,$(p))))

.PHONY: $(addprefix formal-proof-,$(FORMAL_NAMES))

$(addprefix formal-proof-,$(FORMAL_NAMES)): formal-proof-%: formal-reduced
	@p="$(filter $*:%,$(FORMAL_PROOFS))"; rest=$${p#*:}; file=$${rest%%:*}; task=$${rest#*:}; \
	dir=$(FORMAL_DIR)/$*; rm -rf $$dir $(FORMAL_DIR)/$*.verdict; start=$$(date +%s); \
	SIR_FORMAL_REDUCED=$(abspath $(FORMAL_REDUCED)) TMPDIR=/tmp \
	  timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $$dir $$file $$task > $(FORMAL_DIR)/$*.log 2>&1; \
	took=$$(( $$(date +%s) - start )); \
	if [ -f $$dir/PASS ]; then \
	  echo "formal: $* passed in $$took s" | tee $(FORMAL_DIR)/$*.verdict; \
	else \
	  echo "formal: $* FAILED after $$took s" | tee $(FORMAL_DIR)/$*.verdict; \
	  grep -h "summary:\|DONE" $(FORMAL_DIR)/$*.log | grep -v "Elapsed" | tail -6; \
	fi

formal: $(addprefix formal-proof-,$(FORMAL_NAMES))
	@pass=0; fail=0; \
	for name in $(FORMAL_NAMES); do \
	  if grep -q " passed in " $(FORMAL_DIR)/$$name.verdict 2>/dev/null; then \
	    pass=$$((pass + 1)); \
	  else \
	    fail=$$((fail + 1)); echo "formal: $$name has no passing verdict"; \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]
