#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."

# The first draw took 15 rows per class over the nine units of the first landing. A unit
# that lands later gets its own draw with its own seed: -s seed -n rows per class units...
SEED=satun-tdec-mutants-1
PER_CLASS=15
while getopts "s:n:" option; do
  case $option in
    s) SEED=$OPTARG ;;
    n) PER_CLASS=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
UNITS=(prim csr dma ratedm qpp llrmem siso stop sched)
[[ $# -eq 0 ]] || UNITS=("$@")
OPERATORS=dv/mutants/operators.txt
TABLE=dv/mutants/mutants.tsv

seeded() { openssl enc -aes-256-ctr -pass pass:"$1" -nosalt -pbkdf2 </dev/zero 2>/dev/null; }

# CANDIDATE LINES
# unit, class, file, line, trimmed text and the operators that change it. A line is control when it
# sits in a state case or a reset branch or names a control signal. Skipped: conditional
# compilation (assertion blocks), port lists, declarations, typedef bodies, loop and generate
# headers, parameter overrides, system tasks and comments. A match inside [] is never taken.
candidates() {
  local files=()
  for unit in "${UNITS[@]}"; do
    for file in rtl/"$unit"/*.sv; do
      [[ $(head -n 2 "$file") == *[Gg]enerated* ]] || files+=("$file")
    done
  done
  perl -e '
    open my $ops, "<", shift @ARGV or die;
    my @pattern = map { chomp; (split /\t/, $_, -1)[2] } <$ops>;
    my $control = qr/^(state|valid|ready|en|enable|busy|done|start|stop|idle|run|running|req|
      request|ack|grant|owner|own|owned|count|cnt|ptr|pointer|index|last|first|full|empty|pending|
      halt|hold|error|err|accept|fire|push|pop|issue|retire|active|fetch|phase|iter|flush|abort|
      credit|outstanding|head|turn|slot|lock|wait|go|beats|remaining|left|limit|irq|rst|reset)$/x;
    for my $file (@ARGV) {
      my ($unit) = $file =~ m{^rtl/(\w+)/};
      open my $in, "<", $file or die;
      my ($cond, $ports, $typedef, $fsm, $reset) = (0, 0, 0, 0, 0);
      while (my $text = <$in>) {
        chomp $text;
        my $line = $.;
        if ($text =~ /^\s*`if/) { $cond++; next; }
        if ($text =~ /^\s*`endif/) { $cond--; next; }
        next if $cond > 0;
        if ($text =~ /^\s*module\b/) { $ports = 1; }
        if ($ports) { $ports = 0 if $text =~ /^\s*\);/; next; }
        if ($text =~ /^\s*typedef\b.*\{\s*$/) { $typedef = 1; next; }
        if ($typedef) { $typedef = 0 if $text =~ /\}/; next; }
        $fsm = 1 if $text =~ /\bcase\s*\(\s*\w*state/;
        $fsm = 0 if $text =~ /\bendcase\b/;
        if ($reset) {
          $reset -= () = $text =~ /\bend\b/g;
          $reset = $reset > 0 ? $reset + (() = $text =~ /\bbegin\b/g) : 0;
        }
        my $in_reset = $reset > 0;
        $reset = 1 if $text =~ /\bif\s*\(\s*!\s*i_rst_n\b.*\bbegin\b/;
        (my $code = $text) =~ s{\s*//.*}{};
        next if $code =~ /^\s*$/;
        next if $code =~ /^\s*(logic|wire|reg|bit|byte|int|integer|longint|localparam|parameter|
          typedef|input|output|inout|genvar|import|package|endpackage|module|endmodule|function|
          endfunction|task|endtask|for|assert|assume|cover|property)\b/x;
        next if $code =~ /^\s*\w+_[te]\s+\w+/;
        next if $code =~ /^\s*\.[A-Z][A-Z0-9_]*\s*\(/ || $code =~ /\bbegin\s*:\s*g_/;
        next if $code =~ /\$(display|error|fatal|warning|info)\b/;
        my @applicable;
        for my $n (0 .. $#pattern) {
          push @applicable, $n + 1 if $code =~ /$pattern[$n](?![^\[\]]*\])/;
        }
        next unless @applicable;
        my $class = ($fsm || $in_reset) ? "control" : "datapath";
        for my $word ($code =~ /[A-Za-z_]\w*/g) {
          $class = "control" if grep { lc($_) =~ $control } split /_/, $word;
        }
        (my $trimmed = $text) =~ s/^\s+|\s+$//g;
        print join("\t", $unit, $class, $file, $line, $trimmed, join(",", @applicable)), "\n";
      }
    }' "$OPERATORS" "${files[@]}"
}

# MUTATION OF ONE LINE
# $1 operator number, $2 trimmed text; prints the new text, comment kept
mutate() {
  perl -e '
    my ($number, $text) = @ARGV;
    open my $ops, "<", "'"$OPERATORS"'" or die;
    my ($old, $new, $pattern) = split /\t/, (<$ops>)[$number - 1] =~ s/\n//r, -1;
    my ($code, $comment) = $text =~ m{^(.*?)(\s*//.*)?$};
    $code =~ s/$pattern(?![^\[\]]*\])/$new/;
    print $code, $comment // "", "\n";' "$1" "$2"
}

# DRAW
[[ -f $TABLE ]] || printf 'id\tunit\tclass\tfile\tline\told\tnew\ttest\n' >"$TABLE"
drawn=$(awk -F'\t' 'NR > 1 { print $4 ":" $5 }' "$TABLE")
next_id=$(awk -F'\t' 'NR > 1 { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }' "$TABLE")
pool=$(candidates | awk -F'\t' -v drawn="$drawn" '
  BEGIN { split(drawn, list, "\n"); for (i in list) seen[list[i]] = 1 }
  !(($3 ":" $4) in seen)')

rows=$(for class in control datapath; do
  awk -F'\t' -v class="$class" '$2 == class' <<<"$pool" |
    shuf --random-source=<(seeded "$SEED-$class") |
    awk -F'\t' '{ print ++rank[$1] "\t" NR "\t" $0 }' | sort -n -k1,1 -k2,2 |
    awk -v count="$PER_CLASS" 'NR <= count' | cut -f3-
done | sort -t $'\t' -k3,3 -k4,4n)

while IFS=$'\t' read -r unit class file line text applicable; do
  operator=$(tr , '\n' <<<"$applicable" | shuf -n 1 --random-source=<(seeded "$SEED-$file:$line"))
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\ttest-%s\n' "$next_id" "$unit" "$class" "$file" "$line" \
    "$text" "$(mutate "$operator" "$text")" "$unit" >>"$TABLE"
  next_id=$((next_id + 1))
done <<<"$rows"

awk -F'\t' 'NR > 1 { n[$3]++ } END { for (c in n) print c ": " n[c] " rows" }' "$TABLE"
