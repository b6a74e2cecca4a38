# Formal proofs

# The proofs are tests with rules of their own (make test-formal_seq proves
# the sequencer and its banks), and make test leaves them out. The eqy proofs
# of the mutants stay under make eqy, because they take 4 to 9 minutes each.
FORMAL_TESTS       := formal_seq
FORMAL_EXTRA_STEPS :=
