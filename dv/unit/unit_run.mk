# ----------------------------------------------------------------------------
# unit_run.mk
# Wall-clock limit of the unit-test runs
# ----------------------------------------------------------------------------

# The longest unit run takes about 3 s. A run that outlives the limit exits 3,
# which the mutant runs count as a time-out and not as a kill. Each unit.mk
# includes this file, because the mutant runs read a unit.mk alone.
UNIT_LIMIT ?= 300
unit_run   ?= status=0; timeout --foreground --kill-after=30 $(UNIT_LIMIT) $(2) || status=$$?; \
              case $$status in \
                0) ;; \
                124 | 137) echo "FAIL $(1): ran out of time after $(UNIT_LIMIT) s or was killed"; exit 3 ;; \
                *) exit 1 ;; \
              esac
