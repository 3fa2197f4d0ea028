// every warning of slang's default set fails the build
-Werror
