#!/usr/bin/env perl
# Check the coverage reports: usage check.pl DIR LINE_MIN BRANCH_MIN
# Fails on a figure below its minimum, a cover point never hit, a failed run
# off the known lists, a missing report or a line that does not parse.
use strict;
use warnings;

my ($dir, $line_min, $branch_min) = @ARGV;
die "usage: check.pl DIR LINE_MIN BRANCH_MIN\n" unless defined $branch_min;
my @faults;

sub lines_of {
  my ($file) = @_;
  open(my $in, '<', $file) or do { push @faults, "missing report $file"; return () };
  my @lines = <$in>;
  close $in;
  chomp @lines;
  push @faults, "empty report $file" unless @lines;
  return @lines;
}

# Runs
for (lines_of("$dir/results.txt")) {
  next if /^PASS \S+$/ || /^known FAIL \S+ \(exit \d+\)$/;
  push @faults, /^unexpected FAIL/ ? "run: $_" : "unparsed in results.txt: $_";
}

# Lines and branches per unit
my @summary = lines_of("$dir/summary.txt");
my $header = shift @summary // '';
push @faults, "unparsed header in summary.txt: $header"
  unless $header =~ /^unit\s+lines\s+branches\s+excluded$/;
my $units = 0;
for (@summary) {
  if (m{^(\S+)\s+(\d+)/(\d+) \d+\.\d%\s+(\d+)/(\d+) \d+\.\d%\s+\d+$}) {
    my ($unit, $lines_hit, $lines, $branches_hit, $branches) = ($1, $2, $3, $4, $5);
    $units++;
    push @faults, "$unit: lines $lines_hit/$lines below $line_min%"
      if $lines == 0 || 100 * $lines_hit < $line_min * $lines;
    push @faults, "$unit: branches $branches_hit/$branches below $branch_min%"
      if $branches > 0 && 100 * $branches_hit < $branch_min * $branches;
  } elsif (/^(no points|unused exclusion): /) {
    push @faults, $_;
  } else {
    push @faults, "unparsed in summary.txt: $_";
  }
}
push @faults, "no unit in summary.txt" unless $units;

# Cover points: every declared point reported and hit
my %hits;
for (lines_of("$dir/points.txt")) {
  if (/^(\S+)\s+(\d+)$/) { $hits{$1} = $2; } else { push @faults, "unparsed in points.txt: $_"; }
}
# A label may stand on the line before its cover property
for my $source (glob('dv/coverage/*.sv')) {
  open(my $in, '<', $source) or die "$source: $!\n";
  my $text = do { local $/; <$in> };
  close $in;
  my $module = '';
  while ($text =~ /^\s*module\s+(\w+)|^\s*(\w+)\s*:\s*cover\s+property|^\s*`THB_COVER\((\w+),/mg) {
    if (defined $1) { $module = $1; next; }
    my $point = "$module." . ($2 // $3);
    if (!exists $hits{$point}) { push @faults, "cover point $point not reported"; }
    elsif ($hits{$point} == 0) { push @faults, "cover point $point never hit"; }
  }
}

if (@faults) {
  print "coverage: $_\n" for @faults;
  print "coverage: " . scalar(@faults) . " faults\n";
  exit 1;
}
print "coverage: every figure at or above its minimum, every cover point hit\n";
