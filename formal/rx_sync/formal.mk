# Proof that the cross-correlation reads its first-sample flag only after a
# write, by k-induction. A task that fails or ends undecided fails the target.
.PHONY: formal-rx_sync
formal-rx_sync: formal-files-rx_sync
	@mkdir -p build/formal
	@( cd formal/rx_sync && TMPDIR=/tmp sby -f --prefix $(CURDIR)/build/formal/first first.sby ) \
	  > build/formal/first.log 2>&1; status=$$?; \
	  grep -E 'DONE \(' build/formal/first.log || { echo "first: no result"; status=1; }; exit $$status
