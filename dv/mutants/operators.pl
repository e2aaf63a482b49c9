# Mutation operators for draw.sh, tried in this order from a start set by the row id
use strict;
use warnings;

our @ops = (
  [qr/(?<![=!<>])==(?!=)/,                         sub { '!=' }],
  [qr/!=(?!=)/,                                    sub { '==' }],
  [qr/(?<![<\-|])<(?![<=\-])/,                     sub { '<=' }],
  [qr/(?<![>\-=|])>(?![>=])/,                      sub { '>=' }],
  [qr/&&/,                                         sub { '||' }],
  [qr/\|\|/,                                       sub { '&&' }],
  [qr/(?<!\+)\+(?![+:])/,                          sub { '-' }],
  [qr/(?<!-)-(?![-:>])/,                           sub { '+' }],
  [qr/~/,                                          sub { '' }],
  [qr/!(?!=)/,                                     sub { '' }],
  [qr/1'b1/,                                       sub { "1'b0" }],
  [qr/1'b0/,                                       sub { "1'b1" }],
  [qr/(?<![&~])&(?!&)/,                            sub { '|' }],
  [qr/(?<![|~])\|(?![|\-=])/,                      sub { '&' }],
  [qr/<<(?!<)/,                                    sub { '>>' }],
  [qr/>>(?!>)/,                                    sub { '<<' }],
  [qr/(?<!\w)'0(?!\w)/,                            sub { "'1" }],
  [qr/(?<!\w)'1(?!\w)/,                            sub { "'0" }],
  [qr/\[(\d+)\]/,                                  sub { '[' . ($1 + 1) . ']' }],
  [qr/(?<![\w.\$'])(?:(\d*'[sS]?[dD])(\d+)|(\d+)(?![\w'.]))/,
                                                   sub { defined $1 ? $1 . ($2 + 1) : $3 + 1 }],
);

# New text of the line, or undef when no operator applies. The left side of
# an assignment, a port name and a trailing comment are never changed.
sub mutate {
  my ($text, $id) = @_;
  my ($code, $comment) = $text =~ m{^(.*?)(//.*)?$};
  $comment //= '';
  my ($prefix, $region) = ('', $code);
  if ($code =~ /^(\s*\.\w+\s*\()(.*)$/) {
    ($prefix, $region) = ($1, $2);
  } elsif ($code !~ /^\s*(if|else|end|case|unique|priority)\b/
      && $code =~ /^(\s*(?:assign\s+)?[\w.\[\]:+\-*' ]+?\s*(?:<=|=)(?!=)\s*)(.*)$/) {
    ($prefix, $region) = ($1, $2);
  }
  for my $k (0 .. $#ops) {
    my ($re, $to) = @{$ops[($id + $k) % @ops]};
    if ($region =~ s/$re/$to->()/e) {
      return $prefix . $region . $comment;
    }
  }
  return undef;
}

1;
