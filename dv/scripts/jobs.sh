# Job slots and the compiler cache, sourced by the test, proof and mutant
# runners
#
# Every job takes a token from a jobserver in GNU make's fifo form before it
# starts and gives it back when it ends. Verilator hands its C++ build to make
# without -j when MAKEFLAGS names a jobserver, so the compilers take their
# slots from the same pool. Under make ci the pool is make's own. A runner
# started on its own makes a pool of nproc tokens for itself and its children.

slots_fd=
slots_fifo=

slots_init() {
  local auth path count
  auth=$(grep -oE -- '--jobserver-auth=fifo:[^ ]+' <<<"${MAKEFLAGS:-}" | tail -n 1)
  path=${auth#--jobserver-auth=fifo:}
  if [[ -n $auth && -p $path ]]; then
    exec {slots_fd}<>"$path"
    return 0
  fi

  # A pool of our own
  count=$(nproc)
  slots_fifo=$(mktemp -u "${TMPDIR:-/tmp}/bdn_slots.XXXXXX")
  mkfifo -m 600 "$slots_fifo" || {
    echo "jobs: cannot make the jobserver fifo $slots_fifo"
    exit 1
  }
  exec {slots_fd}<>"$slots_fifo"
  printf "%${count}s" "" | tr ' ' '+' >&"$slots_fd"
  export MAKEFLAGS="-j$count --jobserver-auth=fifo:$slots_fifo"
  trap 'rm -f "$slots_fifo"' EXIT
}

# Run a command in the background once a token is free. The job gives the
# token back itself, so a runner that waits for a slot never holds the token
# of a job that has ended.
slots_start() {
  local token
  if ! IFS= read -r -n 1 -d '' -u "$slots_fd" token; then
    echo "jobs: the jobserver fifo closed"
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
