# Tool checks, environment and slow-corner libraries for the synthesis scripts.
# Sourced with $here, $root and $build set, and a fail function defined.

[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME must point to the OpenROAD flow scripts"
for tool in yosys sta python3; do
  command -v $tool >/dev/null || fail "$tool not found"
done
libdir=$FLOW_HOME/platforms/asap7/lib/NLDM
export TMPDIR=/tmp
export TERM=${TERM:-xterm}
[ "$TERM" = dumb ] && export TERM=xterm

# Slow-corner RVT libraries, unpacked into the build folder
libs=""
for group in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123; do
  src=$libdir/asap7sc7p5t_$group.lib
  dst=$build/asap7sc7p5t_$group.lib
  if [ -f "$src.gz" ]; then
    gzip -dc "$src.gz" >"$dst"
  elif [ -f "$src" ]; then
    cp "$src" "$dst"
  else
    fail "missing library $src"
  fi
  libs="$libs $dst"
done

# Register file macros used by the RAM wrapper
macro_libs=""
for macro in fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64; do
  src=$libdir/$macro.lib
  [ -f "$src" ] || fail "missing macro library $src"
  cp "$src" "$build/$macro.lib"
  macro_libs="$macro_libs $build/$macro.lib"
done

export SME_ROOT=$root
export SME_BUILD=$build
export SME_LIBS=$libs
export SME_MACRO_LIBS=$macro_libs
