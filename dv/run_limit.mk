# ----------------------------------------------------------------------------
# run_limit.mk
# Wall-clock limit of unit and reference-model test runs
# ----------------------------------------------------------------------------

# A run that outlives its limit exits 3, which the mutant runs count as a
# time-out and not as a kill. The longest unit run takes about 3 s. Each
# unit.mk includes this file, because the mutant runs read a unit.mk alone.
UNIT_LIMIT  ?= 300

# Name, command, limit in seconds, and steps taken before the verdict
limited_run ?= status=0; timeout --foreground --kill-after=30 $(3) $(2) || status=$$?; $(4) \
               case $$status in \
                 0) ;; \
                 124 | 137) echo "FAIL $(1): ran out of time after $(3) s or was killed"; exit 3 ;; \
                 *) echo "FAIL $(1): exit $$status"; exit 1 ;; \
               esac
unit_run    ?= $(call limited_run,$(1),$(2),$(UNIT_LIMIT))
