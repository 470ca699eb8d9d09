#!/usr/bin/env bash
# ============================================================================
# builds.sh : shipped and swept build configurations
# ============================================================================

# Default build first, then the reduced builds that lint and elab cover
BUILDS=(default small w7 mid)

# Parameter sweep, one top-level test each (dv/sweep/README.rst)
SWEEP_BUILDS=(e4p32w7n8 e16p4w9n8 e4p32w9n12 e16p4w7n12 e4p32w7n16 e16p4w9n16
              e8p20w7n12 e12p12w9n16 e8p28w9n8 e12p24w7n13)

sweep_defines() {
  local name=$1
  if [[ ! $name =~ ^e([0-9]+)p([0-9]+)w([0-9]+)n([0-9]+)$ ]]; then
    echo "unknown build ${name}" >&2
    return 1
  fi
  echo "+define+DBK_CORE_ETA=${BASH_REMATCH[1]} +define+DBK_CORE_PHI=${BASH_REMATCH[2]}" \
    "+define+DBK_JET_WINDOW=${BASH_REMATCH[3]} +define+DBK_NUM_OBJECTS=${BASH_REMATCH[4]}"
}

build_defines() {
  case "$1" in
    default) echo "" ;;
    small)   echo "+define+DBK_CORE_ETA=4 +define+DBK_CORE_PHI=8 +define+DBK_JET_WINDOW=7 +define+DBK_NUM_OBJECTS=8" ;;
    w7)      echo "+define+DBK_JET_WINDOW=7" ;;
    mid)     echo "+define+DBK_CORE_ETA=8 +define+DBK_CORE_PHI=16 +define+DBK_NUM_OBJECTS=12" ;;
    *)       sweep_defines "$1" ;;
  esac
}
