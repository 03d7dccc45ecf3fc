#!/usr/bin/env bash
# =============================================================================
# gen_cases.sh : render test pictures with ffmpeg lavfi sources
# =============================================================================
set -euo pipefail

out_dir="$(cd "$(dirname "$0")/../tests/cases" && pwd)"
sws="bitexact+accurate_rnd+full_chroma_int"

# render NAME SIZE FORMAT GRAPH
render() {
  local name="$1" size="$2" format="$3" graph="$4"
  local suffix=8b
  [[ "$format" == yuv420p10le ]] && suffix=10b
  ffmpeg -hide_banner -loglevel error -y -f lavfi -i "$graph" \
    -sws_flags "$sws" -frames:v 1 -pix_fmt "$format" -f rawvideo \
    "$out_dir/${name}_${size}_${suffix}.yuv"
}

# both variants of one source
render_both() {
  render "$1" "$2" yuv420p "$3"
  render "$1" "$2" yuv420p10le "$3"
}

# Partial CTUs in both directions
render_both testsrc2 200x72 "testsrc2=size=200x72:rate=1"
render_both mandelbrot 72x136 "mandelbrot=size=72x136:rate=1"

# Four tiles need a width of at least 1024
render_both smptehdbars 1032x40 "smptehdbars=size=1032x40:rate=1"

# Noise over mid grey, fixed seed
render_both noise 136x72 "color=c=0x808080:size=136x72:rate=1,noise=alls=60:allf=t+u:all_seed=1234"

# Flat content
render_both flat 128x64 "color=c=0x6a7f90:size=128x64:rate=1"

# Forced 32x32 and 16x16 nodes at the right and bottom edges
render_both edges 104x56 "testsrc2=size=104x56:rate=1"
render_both edges 72x112 "mandelbrot=size=72x112:rate=1"

# Saturated 10-bit samples, left half at full scale
ffmpeg -hide_banner -loglevel error -y -f lavfi \
  -i "nullsrc=size=64x64:rate=1,format=yuv420p10le,geq=lum='if(lt(X,32),1023,0)':cb='if(lt(Y,16),1023,0)':cr=1023" \
  -frames:v 1 -pix_fmt yuv420p10le -f rawvideo "$out_dir/saturated_64x64_10b.yuv"

# Flat 32x32 regions between smptehdbars regions, so many blocks have empty
# gradient histograms
render_depths() {
  local name="$1" size="$2" graph8="$3" graph10="$4"
  render "$name" "$size" yuv420p "$graph8"
  render "$name" "$size" yuv420p10le "$graph10"
}
flat_regions="if(mod(floor(X/32)+floor(Y/32),2),%s,lum(X,Y))"
render_depths flatmix 168x72 \
  "smptehdbars=size=168x72:rate=1,format=yuv420p,geq=lum='$(printf "$flat_regions" 90)':cb='cb(X,Y)':cr='cr(X,Y)'" \
  "smptehdbars=size=168x72:rate=1,format=yuv420p10le,geq=lum='$(printf "$flat_regions" 360)':cb='cb(X,Y)':cr='cr(X,Y)'"

# Every sample at full scale, partial CTUs
render_depths saturated_full 72x40 \
  "nullsrc=size=72x40:rate=1,format=yuv420p,geq=lum=255:cb=255:cr=255" \
  "nullsrc=size=72x40:rate=1,format=yuv420p10le,geq=lum=1023:cb=1023:cr=1023"

# Columns and rows alternating between 0 and full scale, one sample wide in
# the left and top 32x32 regions of each CTU and two samples wide elsewhere
alternate="if(lt(mod(Y,64),32),if(lt(mod(X,64),32),mod(X,2),mod(floor(X/2),2)),if(lt(mod(X,64),32),mod(Y,2),mod(floor(Y/2),2)))"
render_depths saturated_alternate 136x72 \
  "nullsrc=size=136x72:rate=1,format=yuv420p,geq=lum='255*$alternate':cb='255*mod(X+Y,2)':cr='255*mod(floor(Y/2),2)'" \
  "nullsrc=size=136x72:rate=1,format=yuv420p10le,geq=lum='1023*$alternate':cb='1023*mod(X+Y,2)':cr='1023*mod(floor(Y/2),2)'"

# Sinusoidal stripes of period 20 along the prediction direction of one
# angular mode per CTU row, so that the mode predicts the lower 32x32
# regions of its row from the upper ones. Modes 2 to 9 read the column left
# of the CTU and below it, so their rows are two CTUs wide, and the lower
# half of the left CTU is flat to make the 32x32 CU of the right CTU lose to
# its 16x16 CUs.
intra_angle=(32 26 21 17 13 9 5 2 0 -2 -5 -9 -13 -17 -21 -26 -32
  -26 -21 -17 -13 -9 -5 -2 0 2 5 9 13 17 21 26 32)

# stripes FIRST LAST: geq expression of modes FIRST to LAST, one per CTU row
stripes() {
  local first="$1" last="$2" expression="" close="" mode angle phase
  for ((mode = first; mode <= last; mode++)); do
    angle="${intra_angle[mode - 2]}"
    if ((mode >= 18)); then
      phase="X+Y*($angle)/32"
    else
      phase="Y+X*($angle)/32"
    fi
    if ((mode < last)); then
      expression+="if(lt(Y,$((64 * (mode - first + 1)))),sin(2*PI*($phase)/20),"
      close+=")"
    else
      expression+="sin(2*PI*($phase)/20)$close"
    fi
  done
  echo "$expression"
}

# render_stripes NAME WIDTH FIRST LAST [LUMA_WRAPPER]
render_stripes() {
  local name="$1" width="$2" first="$3" last="$4" wrapper="${5:-%s}"
  local size="${width}x$((64 * (last - first + 1)))" waves
  waves="$(printf "$wrapper" "$(stripes "$first" "$last")")"
  render_depths "$name" "$size" \
    "nullsrc=size=$size:rate=1,format=yuv420p,geq=lum='128+90*($waves)':cb=128:cr=128" \
    "nullsrc=size=$size:rate=1,format=yuv420p10le,geq=lum='512+360*($waves)':cb=512:cr=512"
}
render_stripes modes_vertical 64 18 34
render_stripes modes_horizontal 64 10 17
render_stripes modes_positive 128 2 9 "if(lt(X,64)*gte(mod(Y,64),32),0,%s)"
