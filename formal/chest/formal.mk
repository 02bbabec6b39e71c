# Proof of the channel estimator's group noise count by k-induction. A task
# that fails or ends undecided fails the target.
.PHONY: formal-chest
formal-chest: formal-files-chest
	@mkdir -p build/formal
	@( cd formal/chest && TMPDIR=/tmp sby -f --prefix $(CURDIR)/build/formal/group group.sby ) \
	  > build/formal/group.log 2>&1; status=$$?; \
	  grep -E 'DONE \(' build/formal/group.log || { echo "group: no result"; status=1; }; exit $$status
