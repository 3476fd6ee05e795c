#!/usr/bin/env perl
# Candidate lines and fault operators for the mutation campaign
use strict;
use warnings;

# fixed operator list, in this order
my @OPERATORS = qw(eq rel and invert const bit xor negation stuck);

my $CONTROL_NAME = qr/(valid|_en\b|_en_|enable|state|cnt|count|ptr|idx|index|sel|lock|_ok|sof|
                       ev_|st_|err|flag|load|start|done|busy|phase|slot|first|last|restart|pend|
                       req|ack|oof|lof|oom|lom|ais|bdi|timer|hold|claim|age|epoch|switch)/xi;

# bracket depth at every position, so constants in selects stay out of reach
sub depths {
  my ($text) = @_;
  my @depth;
  my $level = 0;
  for my $i (0 .. length($text) - 1) {
    my $c = substr($text, $i, 1);
    $level++ if $c eq '[';
    push @depth, $level;
    $level-- if $c eq ']' && $level > 0;
  }
  return \@depth;
}

# span of the condition of an if on this line, or nothing when it runs on
sub condition_span {
  my ($code) = @_;
  return () unless $code =~ /^\s*(?:end\s+)?(?:else\s+)?if\s*\(/g;
  my $open = pos($code) - 1;
  my $level = 0;
  for my $i ($open .. length($code) - 1) {
    my $c = substr($code, $i, 1);
    $level++ if $c eq '(';
    $level-- if $c eq ')';
    return ($open, $i) if $level == 0;
  }
  return ();
}

# where the right-hand side begins, after a blocking or nonblocking assignment
sub rhs_start {
  my ($code) = @_;
  return 0 if $code =~ /^\s*(?:end\s+)?(?:else\s+)?(?:if|case)\b/;
  if ($code =~ /^\s*(?:assign\s+|wire\s+(?:\[[^\]]*\]\s*)?)?[\w.]+(?:\s*\[[^\]]*\])*\s*(<=|=)(?!=)/) {
    return $+[0];
  }
  return 0;
}

# first match of a pattern at or past START and outside brackets
sub find {
  my ($code, $pattern, $start, $anywhere) = @_;
  my $depth = depths($code);
  while ($code =~ /$pattern/g) {
    my ($from, $to) = ($-[0], $+[0]);
    next if $from < $start;
    next if !$anywhere && $depth->[$from];
    return ($from, $to);
  }
  return ();
}

sub splice_text {
  my ($code, $from, $to, $text) = @_;
  return substr($code, 0, $from) . $text . substr($code, $to);
}

sub plus_one {
  my ($literal) = @_;
  if ($literal =~ /^(\d+)'([sS]?)([bBdDhHoO])([0-9a-fA-F_]+)$/) {
    my ($width, $signed, $letter, $digits) = ($1, $2, $3, $4);
    my $base = lc $letter;
    (my $clean = $digits) =~ s/_//g;
    my $value = $base eq 'd' ? $clean : oct(($base eq 'h' ? '0x' : $base eq 'b' ? '0b' : '0') . $clean);
    $value = ($value + 1) % (2**$width) if $width < 48;
    $value = $value + 1 if $width >= 48;
    my $format = $base eq 'h' ? '%0*x' : $base eq 'b' ? '%0*b' : $base eq 'o' ? '%0*o' : '%0*d';
    my $size = $base eq 'd' ? 1 : length($clean);
    return sprintf("%d'%s%s$format", $width, $signed, $letter, $size, $value);
  }
  return $literal + 1 if $literal =~ /^\d+$/;
  return undef;
}

# every applicable fault of one code line, as operator => new code
sub faults {
  my ($code, $id) = @_;
  my %fault;
  my $start = rhs_start($code);
  my @condition = condition_span($code);
  my @at;

  if (@at = find($code, qr/(?<![=!<>])==(?!=)/, $start, 1)) {
    $fault{eq} = splice_text($code, @at, '!=');
  } elsif (@at = find($code, qr/!=(?!=)/, $start, 1)) {
    $fault{eq} = splice_text($code, @at, '==');
  }

  if (@at = find($code, qr/(?<![<])<(?![<=])/, $start, 0)) {
    $fault{rel} = splice_text($code, @at, '<=');
  } elsif (@at = find($code, qr/(?<![>=-])>(?![>=])/, $start, 0)) {
    $fault{rel} = splice_text($code, @at, '>=');
  } elsif (@at = find($code, qr/(?<![>])>=/, $start, 0)) {
    $fault{rel} = splice_text($code, @at, '>');
  } elsif (@condition && (@at = find($code, qr/(?<![<])<=/, $condition[0], 0)) && $at[0] < $condition[1]) {
    $fault{rel} = splice_text($code, @at, '<');
  }

  if (@at = find($code, qr/&&/, $start, 1)) {
    $fault{and} = splice_text($code, @at, '||');
  }

  if (@condition) {
    my ($open, $close) = @condition;
    my $inner = substr($code, $open + 1, $close - $open - 1);
    $fault{invert} = substr($code, 0, $open) . "(!($inner))" . substr($code, $close + 1);
  }

  if (@at = find($code, qr/\d+'[sS]?[bBdDhHoO][0-9a-fA-F_]+|(?<![\w'.\$])\d+(?![\w'.])/, $start, 0)) {
    my $new = plus_one(substr($code, $at[0], $at[1] - $at[0]));
    $fault{const} = splice_text($code, @at, $new) if defined $new;
  }

  if (@at = find($code, qr/(?<=\w)\[\s*\d+\s*\]/, $start, 1)) {
    my ($index) = substr($code, $at[0], $at[1] - $at[0]) =~ /(\d+)/;
    $fault{bit} = splice_text($code, @at, '[' . ($index > 0 ? $index - 1 : $index + 1) . ']');
  }

  if (@at = find($code, qr/(?<![~])\^(?!~)/, $start, 1)) {
    $fault{xor} = splice_text($code, @at, '|');
  }

  if (@at = find($code, qr/!(?!=)|(?<![\^&|])~(?![\^&|])/, $start, 1)) {
    $fault{negation} = splice_text($code, @at, '');
  }

  if ($start && $code =~ /^(.*?(?:<=|=)(?!=)\s*)(.+?)(;\s*)$/ && $code !~ /^\s*(?:end\s+)?(?:else\s+)?(?:if|for|case)\b/) {
    my ($head, $rhs, $tail) = ($1, $2, $3);
    my $stuck = $rhs eq "1'b0" ? "1'b1" : $rhs eq "1'b1" ? "1'b0" : ($id % 2 ? "1'b1" : "1'b0");
    $fault{stuck} = "$head$stuck$tail";
  }

  return map { exists $fault{$_} ? ([$_, $fault{$_}]) : () } @OPERATORS;
}

# control: conditions, comparisons and control-named targets
sub kind {
  my ($code, $single) = @_;
  return 'control' if $code =~ /^\s*(?:end\s+)?(?:else\s+)?(?:if|case)\b/;
  return 'control' if $code =~ /==|!=|&&|\|\||(?<![<])<(?![<=])|>=|(?<![>=-])>(?![>])/;
  my ($target) = $code =~ /^\s*(?:assign\s+|wire\s+(?:\[[^\]]*\]\s*)?)?([\w.]+)/;
  return 'datapath' unless defined $target;
  return 'control' if $target =~ $CONTROL_NAME || $single->{$target};
  return 'datapath';
}

# lines that hold logic: no comments, declarations, headers, loops or resets
sub candidates {
  my ($file) = @_;
  open my $in, '<', $file or die "$file: $!\n";
  my @text = <$in>;
  close $in;

  # one-bit signals count as control
  my %single;
  for (@text) {
    next unless /^\s*(?:input|output|inout)?\s*(?:wire|reg)\b\s*(?:signed\s*)?(\[)?\s*(.*)$/;
    next if $1;
    my $names = $2;
    $names =~ s/=.*$//;
    $single{$_} = 1 for $names =~ /\b([A-Za-z_]\w*)\b/g;
  }

  my ($in_comment, $in_header) = (0, 0);
  my @lines;
  my $number = 0;
  for my $text (@text) {
    chomp $text;
    $number++;
    my $code = $text;
    if ($in_comment) {
      next unless $code =~ s/^.*?\*\///;
      $in_comment = 0;
    }
    $code =~ s/\/\*.*?\*\///g;
    $in_comment = 1 if $code =~ s/\/\*.*$//;
    $code =~ s/\/\/.*$//;
    next if $code =~ /^\s*$/;

    $in_header = 1 if $code =~ /^\s*module\b/;
    if ($in_header) {
      $in_header = 0 if $code =~ /\)\s*;/;
      next;
    }

    next if $code =~ /^\s*`/;
    next if $code =~ /^\s*(input|output|inout|reg|integer|genvar|localparam|parameter|function|task|real)\b/;
    next if $code =~ /^\s*wire\b/ && $code !~ /=/;
    next if $code =~ /^\s*(always|for|assert|assume|cover|property)\b/;
    next if $code =~ /^\s*\.\w+\s*\(/;
    next if $code =~ /^\s*(?:end\s+)?(?:else\s+)?if\s*\(\s*!\s*\w*(?:rst|reset|presetn)\w*\s*\)/;
    next if $code =~ /\$\w+/;

    my $count = () = faults($code, 0);
    push @lines, [$number, kind($code, \%single), $count] if $count;
  }
  return @lines;
}

my $mode = shift @ARGV // '';
if ($mode eq 'list') {
  for my $file (@ARGV) {
    print join("\t", $file, @$_), "\n" for candidates($file);
  }
} elsif ($mode eq 'pick') {
  my ($id, $file, $number) = @ARGV;
  open my $in, '<', $file or die "$file: $!\n";
  my $text;
  while (<$in>) {
    if ($. == $number) { chomp($text = $_); last; }
  }
  die "$file:$number: no such line\n" unless defined $text;
  my ($code) = $text =~ /^(.*?)(?:\s*\/\/.*)?$/;
  my @choices = faults($code, $id);
  die "$file:$number: no operator applies\n" unless @choices;
  my ($operator, $new) = @{ $choices[0] };
  (my $old = $code) =~ s/^\s+//;
  $new =~ s/^\s+//;
  print join("\t", $operator, $old, $new), "\n";
} else {
  die "usage: operators.pl list FILE... | pick ID FILE LINE\n";
}
