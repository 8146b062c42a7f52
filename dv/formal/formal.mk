# SymbiYosys proofs at small sizes, with a Verilator run of the same
# properties in immediate and concurrent form

SBY       ?= sby
FML_DIR   := dv/formal
FML_BUILD := $(BUILD)/formal
FML_SEED  := 1

# Proofs, each an sby file fml_<name>.sby: engine and depth as reported. The
# cache's fill proof runs the prove task of its sby file, which also has a
# cover task.
FML_PROOFS      := ia out id rob tags hot
FML_ENGINE      := smtbmc bitwuzla
FML_DEPTH_ia    := proved
FML_DEPTH_out   := proved
FML_DEPTH_id    := proved
FML_DEPTH_rob   := proved
FML_DEPTH_tags  := proved
FML_DEPTH_hot   := proved
FML_CHK_ia      := fml_ia_chk
FML_CHK_out     := fml_flat_chk
FML_CHK_id      := fml_id_chk
FML_CHK_rob     := fml_rob_chk
FML_CHK_tags    := fml_hot_chk
FML_CHK_hot     := fml_hot_chk ../chk/fsh_hot_fill_chk

# Properties: proof, requirement, assertion labels. Each label must name an
# immediate and a concurrent assertion in one of the proof's checkers.
FML_PROPERTIES := \
  "rob|1 rows once, in order|a_rob_tag a_rob_room a_rob_bag a_rob_row_order" \
  "id|2 live ID not reissued|a_id_not_live a_id_burst" \
  "ia|3 pairs in tile rows|a_ia_row a_ia_row_pairs" \
  "out|3 pairs at flat index|a_pair_lane a_pair_owner a_pair_dense_index a_pair_no_clash a_pair_write_set a_pair_write_kind a_pair_write_line a_pair_write_data a_pair_once" \
  "ia|4 row and stream timing|a_ia_row a_ia_stream a_ia_dense_index a_ia_gate" \
  "out|4 latency L(F, D)|a_latency" \
  "out|5 slot not overwritten|a_slot_start_free a_slot_free_level a_slot_write_filling a_slot_handover_prompt a_slot_handover_full a_slot_read_handed a_slot_read_back a_slot_free_read_out" \
  "tags|6 hit on equal entry|a_hot_hit" \
  "tags|7 one way per lookup|a_hot_one_way" \
  "hot|7 fill allocation|a_hot_alloc_free a_hot_done_busy" \
  "hot|8 valid beats not written|a_hot_write_free" \
  "hot|7, 8 fill invariants|a_fill_job a_fill_tags a_fill_tag_range a_fill_slot_reads a_fill_slot_done a_fill_slot_shape a_fill_slot_apart a_fill_slot_busy a_fill_row a_fill_row_pending a_fill_data a_fill_done a_fill_entry_wait a_fill_entry_row a_fill_entry_read a_fill_entry_compare a_fill_max"

FML_OUT_RTL := rtl/fsh_pkg.sv dv/spec/fsh_spec_pkg.sv dv/spec/fsh_spec_k_check.sv rtl/fsh_fifo.sv rtl/fsh_lzc.sv rtl/fsh_fp32_round.sv \
               rtl/fsh_fp32_mul_core.sv rtl/fsh_bf16_mul.sv rtl/fsh_fp32_add.sv \
               rtl/fsh_ia_seq.sv rtl/fsh_ia_feed.sv rtl/fsh_ia_pe.sv rtl/fsh_ia_comb.sv \
               rtl/fsh_ia_out.sv rtl/fsh_ia.sv rtl/fsh_ram_sp.sv rtl/fsh_bf16_to_fp32.sv \
               rtl/fsh_fp32_to_bf16.sv rtl/fsh_flat.sv
FML_OUT_TB  := $(addprefix $(FML_DIR)/,fml_pkg.sv fml_reset.sv \
               fml_ia_model.sv fml_spad_stub.sv fml_flat_shadow.sv fml_flat_chk.sv fml_ia_chk.sv \
               fml_ia_top.sv fml_out_top.sv tb_fml_out.sv)
FML_ROB_RTL := rtl/fsh_pkg.sv rtl/fsh_fifo.sv rtl/fsh_skid.sv rtl/fsh_rr_arb.sv \
               rtl/fsh_ram_1r1w.sv rtl/fsh_issue.sv rtl/fsh_rob_rport.sv rtl/fsh_rob_bagq.sv \
               rtl/fsh_rob_win.sv rtl/fsh_rob.sv
FML_ROB_TB  := $(addprefix $(FML_DIR)/,fml_reset.sv fml_rd_mem.sv fml_id_chk.sv fml_rob_chk.sv \
               fml_id_top.sv fml_rob_top.sv tb_fml_rob.sv)

# Random runs: top, parameters, sources. The n2 run is the proof size and
# also runs the proof harnesses with their strengthening invariants. The hot
# run is the cache unit testbench with the tag store checker bound in.
FML_SIMS       := n2 n8 rob hot
FML_SIM_TOP_n2 := tb_fml_out
FML_SIM_TOP_n8 := tb_fml_out
FML_SIM_TOP_rob := tb_fml_rob
FML_SIM_TOP_hot := tb_hot
FML_SIM_GEN_n2 := -GARRAY_N=2 -GD_MAX=16 -GF_MAX=6
FML_SIM_GEN_n8 := -GARRAY_N=8 -GD_MAX=64 -GF_MAX=16
FML_SIM_GEN_rob :=
FML_SIM_GEN_hot := -GHOT_SETS=64 -GHOT_WAYS=2 -GHOT_BEATS=256 -GD_MAX=128
FML_SIM_SRC_n2 := $(FML_OUT_RTL) $(FML_OUT_TB)
FML_SIM_SRC_n8 := $(FML_OUT_RTL) $(FML_OUT_TB)
FML_SIM_SRC_rob := $(FML_ROB_RTL) $(FML_ROB_TB)
FML_SIM_SRC_hot  = $(HOT_RTL) $(HOT_CHK) $(HOT_DIR)/tb_hot.sv $(FML_DIR)/fml_hot_chk.sv \
                  $(FML_DIR)/fml_hot_bind.sv

.PHONY: formal formal-proofs formal-sims formal-hot-cover

# The proofs and runs record their results, and this target checks them
formal: formal-proofs formal-sims
	@printf "%-26s %-5s %-17s %-7s %-7s %s\n" property proof engine depth result time
	@rc=0; for line in $(FML_PROPERTIES); do \
	  proof=$${line%%|*}; rest=$${line#*|}; name=$${rest%%|*}; asserts=$${rest#*|}; \
	  status=$$(cut -d' ' -f1 $(FML_BUILD)/$$proof/status 2>/dev/null); \
	  seconds=$$(cut -d' ' -f3 $(FML_BUILD)/$$proof/status 2>/dev/null); \
	  [ "$$(cat $(FML_BUILD)/$$proof.rc 2>/dev/null)" = 0 ] || status=$${status:-ERROR}; \
	  case $$proof in ia) depth=$(FML_DEPTH_ia); chk=$(FML_CHK_ia);; \
	    out) depth=$(FML_DEPTH_out); chk=$(FML_CHK_out);; \
	    id) depth=$(FML_DEPTH_id); chk=$(FML_CHK_id);; \
	    rob) depth=$(FML_DEPTH_rob); chk=$(FML_CHK_rob);; \
	    tags) depth=$(FML_DEPTH_tags); chk=$(FML_CHK_tags);; \
	    hot) depth="$(FML_DEPTH_hot)"; chk="$(FML_CHK_hot)";; *) depth="?"; chk=none;; esac; \
	  text=$$(for file in $$chk; do cat $(FML_DIR)/$$file.sv; done 2>/dev/null | tr -s '[:space:]' ' '); \
	  [ -n "$$asserts" ] || status=MISSING; \
	  for label in $$asserts; do \
	    case "$$text" in *"$$label : assert ("*) ;; *) status=MISSING;; esac; \
	    case "$$text" in *"$$label : assert property ("*) ;; *) status=MISSING;; esac; \
	  done; \
	  [ "$$status" = PASS ] || depth="-"; \
	  time=$${seconds:+$${seconds}s}; \
	  printf "%-26s %-5s %-17s %-7s %-7s %s\n" "$$name" $$proof "$(FML_ENGINE)" \
	    "$$depth" "$${status:-ERROR}" "$${time:--}"; \
	  [ "$$status" = PASS ] && [ "$$(cat $(FML_BUILD)/$$proof.rc)" = 0 ] || rc=1; \
	done; \
	for sim in $(FML_SIMS); do \
	  result=FAIL; log=$(FML_BUILD)/sim_$$sim/run.log; \
	  if grep -qE '^PASS (fml_|hot$$)' $$log 2>/dev/null && ! grep -q '%Error' $$log; then result=PASS; fi; \
	  printf "%-26s %-5s %-17s %-7s %-7s %s\n" "checkers and SVA, $$sim" run verilator \
	    "seed $(FML_SEED)" $$result "-"; \
	  [ $$result = PASS ] || rc=1; \
	done; \
	if [ $$rc != 0 ]; then echo "formal: FAILED"; exit 1; fi; echo "formal: PASS"

# Run the proofs side by side, each in its own work folder. The tasks of the
# release-order proof run FML_ROB_JOBS at a time (two by default).
formal-proofs:
	@mkdir -p $(FML_BUILD)
	@command -v $(SBY) > /dev/null || { echo "formal: $(SBY) not found"; exit 1; }
	@for proof in $(FML_PROOFS); do \
	  echo "formal: starting proof $$proof"; \
	  rm -rf $(FML_BUILD)/$$proof $(FML_BUILD)/$$proof.rc; \
	  { cd $(FML_DIR) && if [ $$proof = rob ]; then \
	      sh fml_rob_tasks.sh $(abspath $(FML_BUILD))/rob $(SBY); \
	    elif [ $$proof = hot ]; then \
	      $(SBY) -f -d $(abspath $(FML_BUILD))/$$proof fml_$$proof.sby prove; \
	    else \
	      $(SBY) -f -d $(abspath $(FML_BUILD))/$$proof fml_$$proof.sby; \
	    fi > $(abspath $(FML_BUILD))/$$proof.log 2>&1; \
	    echo $$? > $(abspath $(FML_BUILD))/$$proof.rc; \
	    echo "formal: proof $$proof done"; } & \
	done; wait
	@for proof in $(FML_PROOFS); do \
	  status=$$(cut -d' ' -f1 $(FML_BUILD)/$$proof/status 2>/dev/null); \
	  echo "formal: $$proof $${status:-ERROR} (exit $$(cat $(FML_BUILD)/$$proof.rc))"; \
	  if [ "$$status" != PASS ]; then \
	    grep -E "Assert failed|summary|ERROR" $(FML_BUILD)/$$proof.log | tail -n 12; \
	  fi; \
	done

# Build the random runs side by side, then run them
formal-sims:
	@$(foreach s,$(FML_SIMS),mkdir -p $(FML_BUILD)/sim_$(s); \
	  echo "formal: building $(s) run"; \
	  { $(VERILATOR) $(VLT_FLAGS) --timescale 1ns/1ps --top-module $(FML_SIM_TOP_$(s)) \
	      $(FML_SIM_GEN_$(s)) -I$(FML_DIR) --unroll-count 4 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	      -Mdir $(FML_BUILD)/sim_$(s)/obj -o tb $(FML_SIM_SRC_$(s)) \
	      > $(FML_BUILD)/sim_$(s)/build.log 2>&1; \
	    echo $$? > $(FML_BUILD)/sim_$(s)/build.rc; } & ) wait
	@for sim in $(FML_SIMS); do \
	  log=$(FML_BUILD)/sim_$$sim/run.log; rm -f $$log; \
	  if [ "$$(cat $(FML_BUILD)/sim_$$sim/build.rc)" != 0 ]; then \
	    tail -n 20 $(FML_BUILD)/sim_$$sim/build.log; echo "formal: $$sim build failed"; continue; \
	  fi; \
	  echo "formal: running $$sim, seed $(FML_SEED)"; \
	  $(FML_BUILD)/sim_$$sim/obj/tb $(VLT_RUN) +verilator+seed+$(FML_SEED) > $$log 2>&1; \
	  grep -v '^- ' $$log; \
	  grep -qE '^PASS (fml_|hot$$)' $$log || echo "formal: $$sim run failed"; \
	done

# Show the first cycle at which the cache's fill harness reaches a valid
# entry and a data write after it. CI does not run it, because writing the
# traces of the whole cache takes several minutes.
formal-hot-cover:
	@mkdir -p $(FML_BUILD)
	@echo "formal: cache cover run of the fill harness to 18 cycles"
	@cd $(FML_DIR) && $(SBY) -f -d $(abspath $(FML_BUILD))/hot_cover fml_hot.sby cover \
	  > $(abspath $(FML_BUILD))/hot_cover.log 2>&1; rc=$$?; \
	  grep -E "Reached cover|Unreached cover|DONE" $(abspath $(FML_BUILD))/hot_cover.log; exit $$rc
