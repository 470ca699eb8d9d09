#!/usr/bin/env bash
# ============================================================================
# builds.sh : shipped build configurations
# ============================================================================

# Default build first, then the reduced builds that the tests sweep
BUILDS=(default small w7 mid)

build_defines() {
  case "$1" in
    default) echo "" ;;
    small)   echo "+define+DBK_CORE_ETA=4 +define+DBK_CORE_PHI=8 +define+DBK_JET_WINDOW=7 +define+DBK_NUM_OBJECTS=8" ;;
    w7)      echo "+define+DBK_JET_WINDOW=7" ;;
    mid)     echo "+define+DBK_CORE_ETA=8 +define+DBK_CORE_PHI=16 +define+DBK_NUM_OBJECTS=12" ;;
    *)       echo "unknown build $1" >&2; return 1 ;;
  esac
}
