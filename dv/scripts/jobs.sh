# Job slots and the compiler cache, sourced by the test, proof and mutant
# runners
#
# Every job takes a token from a jobserver in GNU make's form before it starts
# and gives it back when it ends. Verilator hands its C++ build to make
# without -j when MAKEFLAGS names a jobserver, so the compilers take their
# slots from the same pool. Under make the pool is make's own pipe. A runner
# started on its own makes a pool of nproc tokens for itself and its children.
#
# The runner and its children hold the pool by descriptor only, so a runner
# keeps its slots when make exits first. The runner reads tokens on a
# descriptor of its own, because make sets the read end it is given
# non-blocking. Output sync is dropped for the children, whose output goes to
# logs, because make finds its lock by a file name.

slots_fd=

slots_init() {
  local auth source word words flags=() overrides= fifo count children_fd
  auth=$(grep -oE -- '--jobserver-auth=[^ ]+' <<<"${MAKEFLAGS:-}" | tail -n 1)
  auth=${auth#--jobserver-auth=}
  case $auth in
    fifo:*) source=${auth#fifo:} ;;
    [0-9]*,[0-9]*) source=/proc/self/fd/${auth%,*} ;;
  esac
  if [[ -n ${source:-} ]] && { exec {slots_fd}<>"$source" {children_fd}<>"$source"; } 2>/dev/null; then
    # Variable overrides follow a lone --, and the options must go before it
    [[ $MAKEFLAGS == *" -- "* ]] && overrides=" -- ${MAKEFLAGS#* -- }"
    read -ra words <<<"${MAKEFLAGS%% -- *}"
    for word in "${words[@]}"; do
      case $word in
        --jobserver-auth=* | --sync-mutex=* | -O* | --output-sync*) ;;
        *) flags+=("$word") ;;
      esac
    done
    export MAKEFLAGS="${flags[*]} --jobserver-auth=$children_fd,$children_fd$overrides"
    return 0
  fi

  # A pool of our own, a fifo that is unlinked once it is open
  count=$(nproc)
  fifo=$(mktemp -u "${TMPDIR:-/tmp}/bdn_slots.XXXXXX")
  mkfifo -m 600 "$fifo" || {
    echo "jobs: cannot make the jobserver fifo $fifo"
    exit 1
  }
  exec {slots_fd}<>"$fifo" {children_fd}<>"$fifo"
  rm -f "$fifo"
  printf "%${count}s" "" | tr ' ' '+' >&"$slots_fd"
  export MAKEFLAGS="-j$count --jobserver-auth=$children_fd,$children_fd"
}

# Run a command in the background once a token is free. The job gives the
# token back itself, so a runner that waits for a slot never holds the token
# of a job that has ended.
slots_start() {
  local token
  if ! IFS= read -r -n 1 -d '' -u "$slots_fd" token; then
    echo "jobs: the jobserver closed"
    exit 1
  fi
  (
    "$@"
    status=$?
    printf '%s' "${token:-+}" >&"$slots_fd"
    exit $status
  ) </dev/null &
}

# The mutant copies and the benches share one compiler cache in the build
# folder when ccache is installed. Verilator's runtime and most of a mutant's
# model then come from the cache. Without ccache everything is compiled.
cache_init() {
  local root=$1
  [[ -n ${OBJCACHE:-} ]] && return 0
  command -v ccache >/dev/null || return 0
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
  export CCACHE_BASEDIR=$root
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  export CCACHE_NOHASHDIR=1
  mkdir -p "$CCACHE_DIR"
}
