#!/bin/sh
# Usage: model/run.sh [build folder] [configuration name ...]
set -eu

here=$(cd "$(dirname "$0")" && pwd)
build=${1:-/tmp/build_model}
[ $# -gt 0 ] && shift
limit=${MODEL_TIME_LIMIT:-300}
threads=${MODEL_THREADS:-0}
mkdir -p "$build"

# name, model, constants
configs='
lock_base    pls_lock  Q0=1 Q1=1 Q2=1 MAXF=0 MAXW=0 WDOG=0 MAXR=0 MAXD=1 DEADLINE=false RMODE=0 LDOWN=0 LWHEN=0 MAXL=0 MAXI=0 KEEPCOMMIT=false
lock_loss    pls_lock  Q0=1 Q1=1 Q2=1 MAXF=1 MAXW=0 WDOG=0 MAXR=0 MAXD=0 DEADLINE=false RMODE=0 LDOWN=0 LWHEN=0 MAXL=0 MAXI=0 KEEPCOMMIT=false
lock_timer   pls_lock  Q0=1 Q1=1 Q2=1 MAXF=0 MAXW=1 WDOG=0 MAXR=0 MAXD=0 DEADLINE=false RMODE=0 LDOWN=0 LWHEN=0 MAXL=0 MAXI=0 KEEPCOMMIT=false
lock_restart pls_lock  Q0=1 Q1=1 Q2=1 MAXF=0 MAXW=0 WDOG=0 MAXR=1 MAXD=0 DEADLINE=false RMODE=0 LDOWN=0 LWHEN=0 MAXL=0 MAXI=0 KEEPCOMMIT=false
lock_deadline   pls_lock Q0=1 Q1=1 Q2=1 MAXF=0 MAXW=0 WDOG=0 MAXR=0 MAXD=0 DEADLINE=true  RMODE=0 LDOWN=0 LWHEN=0 MAXL=0 MAXI=0 KEEPCOMMIT=false
lock_master     pls_lock Q0=0 Q1=1 Q2=1 MAXF=1 MAXW=0 WDOG=0 MAXR=1 MAXD=0 DEADLINE=false RMODE=1 LDOWN=0 LWHEN=0 MAXL=0 MAXI=0 KEEPCOMMIT=false
lock_init_loss  pls_lock Q0=0 Q1=1 Q2=0 MAXF=0 MAXW=1 WDOG=3 MAXR=1 MAXD=0 DEADLINE=false RMODE=1 LDOWN=0 LWHEN=0 MAXL=0 MAXI=1 KEEPCOMMIT=false
lock_init_down  pls_lock Q0=0 Q1=1 Q2=0 MAXF=0 MAXW=1 WDOG=3 MAXR=1 MAXD=0 DEADLINE=false RMODE=1 LDOWN=1 LWHEN=2 MAXL=1 MAXI=0 KEEPCOMMIT=false
lock_init_down_peer pls_lock Q0=0 Q1=1 Q2=0 MAXF=0 MAXW=1 WDOG=3 MAXR=1 MAXD=0 DEADLINE=false RMODE=1 LDOWN=2 LWHEN=2 MAXL=1 MAXI=0 KEEPCOMMIT=false
lock_cut        pls_lock Q0=1 Q1=1 Q2=0 MAXF=0 MAXW=1 WDOG=0 MAXR=0 MAXD=0 DEADLINE=true  RMODE=0 LDOWN=3 LWHEN=1 MAXL=1 MAXI=0 KEEPCOMMIT=false
lock_cut_init   pls_lock Q0=0 Q1=1 Q2=0 MAXF=0 MAXW=1 WDOG=0 MAXR=1 MAXD=0 DEADLINE=true  RMODE=1 LDOWN=3 LWHEN=1 MAXL=1 MAXI=0 KEEPCOMMIT=false
lock_cut_peer   pls_lock Q0=0 Q1=1 Q2=0 MAXF=0 MAXW=1 WDOG=4 MAXR=1 MAXD=0 DEADLINE=true  RMODE=3 LDOWN=3 LWHEN=1 MAXL=1 MAXI=0 KEEPCOMMIT=false
lock_stale      pls_lock Q0=0 Q1=1 Q2=1 MAXF=0 MAXW=0 WDOG=0 MAXR=1 MAXD=0 DEADLINE=false RMODE=1 LDOWN=1 LWHEN=3 MAXL=1 MAXI=0 KEEPCOMMIT=false
lock_third      pls_lock Q0=0 Q1=1 Q2=1 MAXF=0 MAXW=0 WDOG=0 MAXR=2 MAXD=0 DEADLINE=false RMODE=2 LDOWN=0 LWHEN=0 MAXL=0 MAXI=0 KEEPCOMMIT=false
group_base              pls_group Q0=1 Q1=1 Q2=1 MAXF=0 MAXW=0 MAXR=0 MAXD=1 LOSSLINK=0 WDOG=0 RSOCK=1 NA=2 LDOWN=0 MAXL=0 SLOWACK=false
group_loss              pls_group Q0=0 Q1=1 Q2=1 MAXF=1 MAXW=0 MAXR=0 MAXD=0 LOSSLINK=1 WDOG=0 RSOCK=1 NA=2 LDOWN=0 MAXL=0 SLOWACK=false
group_loss_cross        pls_group Q0=1 Q1=0 Q2=1 MAXF=1 MAXW=0 MAXR=0 MAXD=0 LOSSLINK=1 WDOG=0 RSOCK=1 NA=2 LDOWN=0 MAXL=0 SLOWACK=false
group_loss_member       pls_group Q0=0 Q1=1 Q2=1 MAXF=1 MAXW=0 MAXR=0 MAXD=0 LOSSLINK=2 WDOG=0 RSOCK=1 NA=2 LDOWN=0 MAXL=0 SLOWACK=false
group_loss_member_cross pls_group Q0=1 Q1=0 Q2=1 MAXF=1 MAXW=0 MAXR=0 MAXD=0 LOSSLINK=2 WDOG=0 RSOCK=1 NA=2 LDOWN=0 MAXL=0 SLOWACK=false
group_timer             pls_group Q0=0 Q1=1 Q2=1 MAXF=0 MAXW=1 MAXR=0 MAXD=0 LOSSLINK=0 WDOG=1 RSOCK=1 NA=2 LDOWN=0 MAXL=0 SLOWACK=false
group_timer_cross       pls_group Q0=1 Q1=0 Q2=1 MAXF=0 MAXW=1 MAXR=0 MAXD=0 LOSSLINK=0 WDOG=1 RSOCK=1 NA=2 LDOWN=0 MAXL=0 SLOWACK=false
group_local             pls_group Q0=1 Q1=1 Q2=1 MAXF=0 MAXW=1 MAXR=0 MAXD=0 LOSSLINK=0 WDOG=2 RSOCK=1 NA=2 LDOWN=0 MAXL=0 SLOWACK=false
group_restart           pls_group Q0=1 Q1=1 Q2=1 MAXF=0 MAXW=0 MAXR=1 MAXD=0 LOSSLINK=0 WDOG=0 RSOCK=1 NA=2 LDOWN=0 MAXL=0 SLOWACK=false
group_member            pls_group Q0=0 Q1=1 Q2=1 MAXF=0 MAXW=0 MAXR=1 MAXD=0 LOSSLINK=0 WDOG=0 RSOCK=2 NA=2 LDOWN=0 MAXL=0 SLOWACK=false
group_member_cross      pls_group Q0=1 Q1=0 Q2=1 MAXF=0 MAXW=0 MAXR=1 MAXD=0 LOSSLINK=0 WDOG=0 RSOCK=2 NA=2 LDOWN=0 MAXL=0 SLOWACK=false
group_master            pls_group Q0=1 Q1=1 Q2=1 MAXF=0 MAXW=0 MAXR=1 MAXD=0 LOSSLINK=0 WDOG=0 RSOCK=0 NA=2 LDOWN=0 MAXL=0 SLOWACK=false
group_init              pls_group Q0=1 Q1=1 Q2=1 MAXF=0 MAXW=1 MAXR=1 MAXD=0 LOSSLINK=0 WDOG=3 RSOCK=0 NA=2 LDOWN=0 MAXL=0 SLOWACK=false
group_abort_ack         pls_group Q0=0 Q1=1 Q2=1 MAXF=0 MAXW=1 MAXR=1 MAXD=0 LOSSLINK=0 WDOG=4 RSOCK=1 NA=2 LDOWN=0 MAXL=0 SLOWACK=false
group_down_master       pls_group Q0=0 Q1=1 Q2=1 MAXF=0 MAXW=0 MAXR=0 MAXD=0 LOSSLINK=0 WDOG=0 RSOCK=1 NA=2 LDOWN=1 MAXL=1 SLOWACK=true
group_down_relay        pls_group Q0=0 Q1=1 Q2=1 MAXF=0 MAXW=0 MAXR=0 MAXD=0 LOSSLINK=0 WDOG=0 RSOCK=1 NA=2 LDOWN=2 MAXL=1 SLOWACK=false
group_down_member       pls_group Q0=0 Q1=1 Q2=1 MAXF=0 MAXW=0 MAXR=0 MAXD=0 LOSSLINK=0 WDOG=0 RSOCK=1 NA=2 LDOWN=3 MAXL=1 SLOWACK=false
group_down_member_end   pls_group Q0=0 Q1=1 Q2=1 MAXF=0 MAXW=0 MAXR=0 MAXD=0 LOSSLINK=0 WDOG=0 RSOCK=1 NA=2 LDOWN=4 MAXL=1 SLOWACK=false
group_down_both         pls_group Q0=0 Q1=0 Q2=1 MAXF=0 MAXW=0 MAXR=0 MAXD=0 LOSSLINK=0 WDOG=0 RSOCK=1 NA=2 LDOWN=6 MAXL=2 SLOWACK=false
group_down_member_both  pls_group Q0=0 Q1=0 Q2=1 MAXF=0 MAXW=0 MAXR=0 MAXD=0 LOSSLINK=0 WDOG=0 RSOCK=1 NA=2 LDOWN=5 MAXL=2 SLOWACK=false
group_member_loss       pls_group Q0=0 Q1=0 Q2=1 MAXF=1 MAXW=0 MAXR=1 MAXD=0 LOSSLINK=1 WDOG=0 RSOCK=2 NA=2 LDOWN=0 MAXL=0 SLOWACK=false
group_report            pls_group Q0=0 Q1=0 Q2=1 MAXF=0 MAXW=0 MAXR=1 MAXD=0 LOSSLINK=0 WDOG=0 RSOCK=2 NA=2 LDOWN=1 MAXL=1 SLOWACK=false
group_report_relay      pls_group Q0=0 Q1=0 Q2=1 MAXF=0 MAXW=0 MAXR=1 MAXD=0 LOSSLINK=0 WDOG=0 RSOCK=0 NA=2 LDOWN=3 MAXL=1 SLOWACK=false
group_report_down       pls_group Q0=0 Q1=0 Q2=1 MAXF=0 MAXW=0 MAXR=1 MAXD=0 LOSSLINK=0 WDOG=0 RSOCK=0 NA=2 LDOWN=4 MAXL=1 SLOWACK=false
group_report_cut        pls_group Q0=1 Q1=0 Q2=1 MAXF=0 MAXW=0 MAXR=1 MAXD=0 LOSSLINK=0 WDOG=0 RSOCK=0 NA=2 LDOWN=3 MAXL=1 SLOWACK=false
link_faults   pls_link  MAXMSG=2 MAXF=2 MAXR=0 MAXRE=0 RESTARTERS=2 SEQANY=false
link_restart  pls_link  MAXMSG=2 MAXF=1 MAXR=1 MAXRE=1 RESTARTERS=2 SEQANY=false
link_restart2 pls_link  MAXMSG=2 MAXF=0 MAXR=2 MAXRE=2 RESTARTERS=1 SEQANY=false
link_wrap     pls_link  MAXMSG=2 MAXF=1 MAXR=1 MAXRE=1 RESTARTERS=2 SEQANY=true
link_wrap_faults pls_link MAXMSG=2 MAXF=2 MAXR=0 MAXRE=0 RESTARTERS=2 SEQANY=true
link_wrap2    pls_link  MAXMSG=2 MAXF=0 MAXR=2 MAXRE=2 RESTARTERS=1 SEQANY=true
'

failed=0
while read -r name model constants; do
  [ -z "$name" ] && continue
  if [ $# -gt 0 ]; then
    case " $* " in *" $name "*) ;; *) continue ;; esac
  fi

  {
    echo "const"
    for c in $constants; do echo "  ${c%%=*}: ${c#*=};"; done
    cat "$here/$model.m"
  } > "$build/$name.m"

  rumur --threads "$threads" --deadlock-detection stuck --pack-state off --output "$build/$name.c" "$build/$name.m"
  cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread

  start=$(date +%s)
  status=0
  timeout "$limit" "$build/$name" > "$build/$name.log" 2>&1 || status=$?
  took=$(( $(date +%s) - start ))
  states=$(sed -n 's/^\t*\([0-9]*\) states, .*/\1/p' "$build/$name.log" | tail -1)

  if [ "$status" -eq 124 ]; then
    echo "$name: FAIL, over $limit s"
    failed=1
  elif [ "$status" -ne 0 ] || ! grep -q "No error found" "$build/$name.log"; then
    echo "$name: FAIL, see $build/$name.log"
    failed=1
  else
    echo "$name: pass, $states states, $took s"
  fi
done <<EOF
$configs
EOF
exit "$failed"
