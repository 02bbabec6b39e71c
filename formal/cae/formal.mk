# Proofs of the channel-access engine at reduced sizes: the prove task by
# k-induction and the cover task as a bounded search. A task that fails or
# ends undecided fails the target.
.PHONY: formal-cae
formal-cae:
	@mkdir -p build/formal
	cd formal/cae && TMPDIR=/tmp sby -f --prefix $(CURDIR)/build/formal/cae cae.sby
