# Proofs of the channel-access engine at reduced sizes: the prove task by
# k-induction and the cover task as a bounded search. A task that fails or
# ends undecided fails the target.
.PHONY: formal-cae test-cae_proof
formal-cae:
	@mkdir -p build/formal
	cd formal/cae && TMPDIR=/tmp sby -f --prefix $(CURDIR)/build/formal/cae cae.sby prove cover

# The prove task alone, with a result line as a unit test prints it, so that
# make mutants can name the proof as the test of a row. When the induction
# fails but the basecase holds, the deep task searches to depth 24 for a
# counterexample from reset. A proof left undecided prints no result line and
# is not counted as a kill.
test-cae_proof:
	@mkdir -p build/formal
	@log=build/formal/cae_proof.log; \
	  ( cd formal/cae && TMPDIR=/tmp sby -f --prefix $(CURDIR)/build/formal/cae_proof cae.sby prove ) \
	  > $$log 2>&1; status=$$?; \
	  if [ $$status -eq 4 ]; then \
	    ( cd formal/cae && TMPDIR=/tmp sby -f --prefix $(CURDIR)/build/formal/cae_proof cae.sby deep ) \
	    >> $$log 2>&1; deep=$$?; \
	    [ $$deep -eq 2 ] && status=2; \
	  fi; \
	  case $$status in \
	    0) echo "PASS cae_proof" ;; \
	    2) echo "FAIL cae_proof: counterexample from reset, see $$log" ;; \
	    16) echo "FAIL cae_proof: build failed, see $$log" ;; \
	    *) echo "UNDECIDED cae_proof: sby status $$status, see $$log" ;; \
	  esac; exit $$status
